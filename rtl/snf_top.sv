// Sunfish-DSSS receive channel

module snf_top
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Samples
    input logic                i_sample_valid,
    input logic [SAMPLE_W-1:0] i_sample_i,
    input logic [SAMPLE_W-1:0] i_sample_q,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // AXI4-Stream master
    output logic [AXIS_W-1:0] o_tdata,
    output logic [KEEP_W-1:0] o_tkeep,
    output logic              o_tlast,
    output logic              o_tuser,
    output logic              o_tvalid,
    input  logic              i_tready,

    // Interrupt
    output logic o_irq
);

  // Configuration and controls
  cfg_t                             cfg;
  ctrl_t                            ctrl;
  logic                             cfg_update;
  code_write_t                      code_write;

  // Sample path
  sample_t                          input_sample;
  logic                             fe_valid;
  sample_t                          fe_sample;
  logic           [    INDEX_W-1:0] fe_index;
  logic           [     GAIN_W-1:0] agc_gain;
  logic           [    POWER_W-1:0] agc_power;
  logic           [     FREQ_W-1:0] carrier_freq;
  logic                             fll_running;
  logic signed    [    ANGLE_W-1:0] afc_phase;

  // Fingers and code
  chip_taps_t     [NUM_FINGERS-1:0] taps;
  nco_ctrl_t      [NUM_FINGERS-1:0] nco;
  logic           [NUM_FINGERS-1:0] chip_strobe;
  code_chip_t     [   NUM_GENS-1:0] code_chip;
  wiped_chip_t    [NUM_FINGERS-1:0] wiped;
  prompt_dump_t   [NUM_FINGERS-1:0] dump;
  finger_status_t [NUM_FINGERS-1:0] finger_status;
  finger_cmd_t                      finger_cmd;
  gen_cmd_t                         gen_cmd;
  logic                             gen_cmd_valid;
  logic                             gen_cmd_ready;
  sym_phase_cmd_t                   sym_phase_cmd;
  logic                             ref_req;
  ref_chips_t                       ref_chips;
  logic                             symbol_locked;

  // Acquisition and control
  acq_cmd_t                         acq_cmd;
  logic                             acq_cmd_valid;
  logic                             acq_cmd_ready;
  logic                             acq_abort;
  acq_result_t                      acq_result;
  logic                             cfg_pending;
  carrier_cmd_t                     carrier_cmd;
  channel_state_e                   channel_state;
  logic                             tracking;
  logic                             channel_erase;
  logic                             stamp_hold;
  logic           [   FINGER_W-1:0] main_finger;
  dwell_event_t                     dwell_event;

  // Symbols, bursts and output
  hyp_decision_t                    hyp_decision;
  data_decision_t                   data_decision;
  diff_phase_t                      diff_phase;
  timing_cmd_t                      timing_cmd;
  burst_event_t                     burst_event;
  burst_open_t                      burst_open;
  soft_symbol_t                     soft_symbol;
  report_word_t                     report_word;
  out_status_t                      out_status;
  out_event_t                       out_event;
  logic           [      SEQ_W-1:0] burst_seq;

  assign input_sample.re = i_sample_i;
  assign input_sample.im = i_sample_q;

  // Registers
  snf_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_cfg          (cfg),
      .o_cfg_update   (cfg_update),
      .o_cfg_pending  (cfg_pending),
      .o_ctrl         (ctrl),
      .o_code_write   (code_write),
      .i_state        (channel_state),
      .i_finger_status(finger_status),
      .i_agc_gain     (agc_gain),
      .i_power        (agc_power),
      .i_freq         (carrier_freq),
      .i_burst_seq    (burst_seq),
      .i_dwell_event  (dwell_event),
      .i_burst_event  (burst_event),
      .i_out_event    (out_event),
      .o_irq          (o_irq)
  );

  // Frontend
  snf_frontend u_frontend (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_sample_valid),
      .i_sample  (input_sample),
      .i_cfg     (cfg),
      .i_ctrl    (ctrl),
      .i_tracking(tracking),
      .i_freq    (carrier_freq),
      .o_valid   (fe_valid),
      .o_sample  (fe_sample),
      .o_index   (fe_index),
      .o_agc_gain(agc_gain),
      .o_power   (agc_power)
  );

  // Interpolator
  snf_interp u_interp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (fe_valid),
      .i_sample(fe_sample),
      .i_index (fe_index),
      .i_cfg   (cfg),
      .i_ctrl  (ctrl),
      .i_nco   (nco),
      .o_taps  (taps)
  );

  // Code generators
  for (genvar f = 0; f < NUM_FINGERS; f++) begin : g_strobe
    assign chip_strobe[f] = taps[f].strobe;
  end

  snf_code u_code (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (cfg),
      .i_cfg_update(cfg_update),
      .i_code_write(code_write),
      .i_strobe    (chip_strobe),
      .i_cmd       (gen_cmd),
      .i_cmd_valid (gen_cmd_valid),
      .o_cmd_ready (gen_cmd_ready),
      .i_sym_phase (sym_phase_cmd),
      .i_ref_req   (ref_req),
      .o_ref       (ref_chips),
      .o_chip      (code_chip)
  );

  // Rake fingers
  for (genvar f = 0; f < NUM_FINGERS; f++) begin : g_finger
    snf_finger #(
        .INDEX(f)
    ) u_finger (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cfg          (cfg),
        .i_ctrl         (ctrl),
        .i_taps         (taps[f]),
        .i_code         (code_chip[f]),
        .i_cmd          (finger_cmd),
        .i_symbol_locked(symbol_locked),
        .o_nco          (nco[f]),
        .o_wiped        (wiped[f]),
        .o_dump         (dump[f]),
        .o_status       (finger_status[f])
    );
  end

  // Acquisition engine
  snf_acq u_acq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (fe_valid),
      .i_sample   (fe_sample),
      .i_index    (fe_index),
      .i_cfg      (cfg),
      .i_cmd      (acq_cmd),
      .i_cmd_valid(acq_cmd_valid),
      .o_cmd_ready(acq_cmd_ready),
      .i_abort    (acq_abort),
      .o_ref_req  (ref_req),
      .i_ref      (ref_chips),
      .i_ref_code (code_chip[GEN_ACQ]),
      .o_result   (acq_result)
  );

  // Channel control
  snf_dwell u_dwell (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_ctrl         (ctrl),
      .i_cfg_pending  (cfg_pending),
      .i_index        (fe_index),
      .o_acq_cmd      (acq_cmd),
      .o_acq_cmd_valid(acq_cmd_valid),
      .i_acq_cmd_ready(acq_cmd_ready),
      .o_acq_abort    (acq_abort),
      .i_acq_result   (acq_result),
      .o_gen_cmd      (gen_cmd),
      .o_gen_cmd_valid(gen_cmd_valid),
      .i_gen_cmd_ready(gen_cmd_ready),
      .i_code         (code_chip),
      .i_sym_phase    (sym_phase_cmd.valid),
      .o_finger_cmd   (finger_cmd),
      .i_finger_status(finger_status),
      .o_carrier_cmd  (carrier_cmd),
      .i_freq         (carrier_freq),
      .i_fll_running  (fll_running),
      .i_burst_event  (burst_event),
      .o_state        (channel_state),
      .o_tracking     (tracking),
      .o_erase        (channel_erase),
      .o_stamp_hold   (stamp_hold),
      .o_main_finger  (main_finger),
      .o_event        (dwell_event)
  );

  // Carrier loops
  snf_carrier u_carrier (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_cmd        (carrier_cmd),
      .i_main_finger(main_finger),
      .i_dump       (dump),
      .i_diff       (diff_phase),
      .o_freq       (carrier_freq),
      .o_fll_running(fll_running),
      .o_afc_phase  (afc_phase)
  );

  // Symbol unit
  snf_symbol u_symbol (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_wiped        (wiped),
      .i_finger_status(finger_status),
      .i_main_finger  (main_finger),
      .i_reacq        ((channel_state == CH_REACQ) || channel_erase),
      .i_timing_cmd   (timing_cmd),
      .i_afc_phase    (afc_phase),
      .o_hyp          (hyp_decision),
      .o_data         (data_decision),
      .o_diff         (diff_phase),
      .o_sym_phase    (sym_phase_cmd),
      .o_locked       (symbol_locked)
  );

  // Burst framing
  snf_burst u_burst (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_ctrl         (ctrl),
      .i_index        (fe_index),
      .i_state        (channel_state),
      .i_stamp_hold   (stamp_hold),
      .i_dwell_event  (dwell_event),
      .i_hyp          (hyp_decision),
      .i_data         (data_decision),
      .i_finger_status(finger_status),
      .i_main_finger  (main_finger),
      .i_freq         (carrier_freq),
      .o_timing_cmd   (timing_cmd),
      .o_event        (burst_event),
      .o_open         (burst_open),
      .o_soft         (soft_symbol),
      .o_report       (report_word),
      .o_seq          (burst_seq),
      .i_out_status   (out_status)
  );

  // Output stream
  snf_out u_out (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_open  (burst_open),
      .i_soft  (soft_symbol),
      .i_report(report_word),
      .o_status(out_status),
      .o_event (out_event),
      .o_tdata (o_tdata),
      .o_tkeep (o_tkeep),
      .o_tlast (o_tlast),
      .o_tuser (o_tuser),
      .o_tvalid(o_tvalid),
      .i_tready(i_tready)
  );

endmodule
