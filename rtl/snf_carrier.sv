// Sunfish-DSSS carrier loops

module snf_carrier
  import snf_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Only the carrier fields of the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                           i_cfg,
    input  prompt_dump_t [NUM_FINGERS-1:0] i_dump,
    /* verilator lint_on UNUSEDSIGNAL */
    input  carrier_cmd_t                   i_cmd,
    input  logic         [   FINGER_W-1:0] i_main_finger,
    input  diff_phase_t                    i_diff,
    output logic         [     FREQ_W-1:0] o_freq,
    output logic                           o_fll_running,
    output logic signed  [    ANGLE_W-1:0] o_afc_phase
);

  logic                     clear;
  logic                     centre_r;
  logic        [FREQ_W-1:0] freq_r;
  logic signed [FREQ_W-1:0] fll_step;
  logic signed [FREQ_W-1:0] afc_step;
  logic                     stepping;
  logic        [FREQ_W-2:0] step_majority;
  logic        [FREQ_W-1:0] freq_stepped;

  assign clear = i_cmd.set_valid || i_cmd.restore;

  // Run the FLL on the main finger
  snf_carrier_fll u_fll (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_start     (i_cmd.fll_start),
      .i_stop      (i_cmd.afc_start),
      .i_discard   (i_cmd.discard),
      .i_bias_valid(i_cmd.fll_bias_valid),
      .i_bias      (i_cmd.fll_bias),
      .i_dump      (i_dump[i_main_finger]),
      .i_k1        (i_cfg.fll_k1),
      .i_k2        (i_cfg.fll_k2),
      .i_steps     (i_cfg.fll_steps),
      .i_dump_chips(i_cfg.dump_chips),
      .i_dumps     (i_cfg.fll_dumps),
      .o_step      (fll_step),
      .o_running   (o_fll_running)
  );

  // Run the AFC on the combined phase
  snf_carrier_afc u_afc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear),
      .i_start    (i_cmd.afc_start),
      .i_diff     (i_diff),
      .i_dqpsk    (i_cfg.dqpsk),
      .i_avg_shift(i_cfg.afc_avg_shift),
      .i_gain     (i_cfg.afc_gain),
      .i_sf       (i_cfg.sf),
      .o_phase    (o_afc_phase),
      .o_step     (afc_step)
  );

  // Add both loop steps
  assign stepping = (fll_step != '0) || (afc_step != '0);
  assign step_majority = (FREQ_W-1)'((freq_r & fll_step) | (freq_r & afc_step) | (fll_step & afc_step));
  assign freq_stepped = (freq_r ^ fll_step ^ afc_step) + {step_majority, 1'b0};

  // Update the carrier word
  // After reset or restore the word follows cfg.search_centre until a set or
  // a loop step moves it, so a new search centre takes effect when the
  // configuration is applied and not only at the next restore.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      centre_r <= 1'b1;
      freq_r   <= i_cfg.search_centre;
    end else if (i_cmd.set_valid) begin
      centre_r <= 1'b0;
      freq_r   <= i_cmd.set_freq;
    end else if (i_cmd.restore) begin
      centre_r <= 1'b1;
      freq_r   <= i_cfg.search_centre;
    end else if (stepping) begin
      centre_r <= 1'b0;
      freq_r   <= freq_stepped;
    end else if (centre_r) begin
      freq_r <= i_cfg.search_centre;
    end
  end

  assign o_freq = freq_r;

`ifndef SYNTHESIS
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_freq, o_afc_phase}));
  a_centre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) centre_r |-> o_freq == $past(
      i_cfg.search_centre
  ));
`endif

endmodule
