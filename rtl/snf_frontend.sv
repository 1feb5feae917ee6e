// Sunfish-DSSS receive frontend

module snf_frontend
  import snf_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  sample_t               i_sample,
    // Only the frontend fields of the configuration and controls are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                  i_cfg,
    input  ctrl_t                 i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_tracking,
    input  logic    [ FREQ_W-1:0] i_freq,
    output logic                  o_valid,
    output sample_t               o_sample,
    output logic    [INDEX_W-1:0] o_index,
    output logic    [ GAIN_W-1:0] o_agc_gain,
    output logic    [POWER_W-1:0] o_power
);

  localparam int WIDE_W = SAMPLE_W + 1;
  localparam int TRIG_W = 16;
  localparam int DC_LATENCY = 2;
  localparam int DC_SHIFTS = 16;
  localparam int HALF_INDEX_W = INDEX_W / 2;
  localparam logic [HALF_INDEX_W-1:0] HALF_INDEX_LAST = '1;

  // Input register
  logic                           in_valid_r;
  sample_t                        in_sample_r;
  logic        [      FREQ_W-1:0] in_freq_r;
  logic        [    DC_LATENCY:0] freeze_r;
  logic        [    DC_LATENCY:0] tracking_r;

  // Stage outputs
  logic                           dc_valid;
  logic signed [      WIDE_W-1:0] dc_re;
  logic signed [      WIDE_W-1:0] dc_im;
  logic                           agc_valid;
  sample_t                        agc_sample;
  logic                           agc_saturated;
  logic signed [      TRIG_W-1:0] nco_cos;
  logic signed [      TRIG_W-1:0] nco_sin;
  logic                           mix_valid;
  logic signed [      WIDE_W-1:0] mix_re;
  logic signed [      WIDE_W-1:0] mix_im;
  logic                           rrc_valid;
  sample_t                        rrc_sample;
  logic                           rrc_saturated;

  // Output index
  logic        [HALF_INDEX_W-1:0] index_low_r;
  logic        [HALF_INDEX_W-1:0] index_high_r;
  logic                           index_low_last_r;

  // Register the inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      freeze_r   <= '0;
      tracking_r <= '0;
    end else begin
      in_valid_r <= i_valid;
      freeze_r   <= {freeze_r[DC_LATENCY-1:0], i_ctrl.agc_freeze};
      tracking_r <= {tracking_r[DC_LATENCY-1:0], i_tracking};
    end
  end

  always_ff @(posedge i_clk) begin
    in_sample_r <= i_sample;
    in_freq_r   <= i_freq;
  end

  // Register the configuration fields
  // The set changes only at a boundary, so one cycle of delay is free and
  // keeps the register file's wiring out of the multiplier stages. The DC
  // shift is held one-hot for the AND-OR shifters of the DC loop.
  logic [       DC_SHIFTS-1:0] dc_select_r;
  logic [                 3:0] agc_shift_r;
  logic [          GAIN_W-1:0] agc_target_r;
  logic [RRC_COEFS*COEF_W-1:0] rrc_coef_r;

  always_ff @(posedge i_clk) begin
    dc_select_r  <= DC_SHIFTS'(1) << i_cfg.dc_shift;
    agc_shift_r  <= i_cfg.agc_shift;
    agc_target_r <= i_cfg.agc_target;
    rrc_coef_r   <= i_cfg.rrc_coef;
  end

  // Remove DC
  snf_frontend_dc #(
      .OUT_W (WIDE_W),
      .SHIFTS(DC_SHIFTS)
  ) u_dc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (in_valid_r),
      .i_sample(in_sample_r),
      .i_select(dc_select_r),
      .o_valid (dc_valid),
      .o_re    (dc_re),
      .o_im    (dc_im)
  );

  // Level the power
  snf_frontend_agc #(
      .IN_W(WIDE_W)
  ) u_agc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (dc_valid),
      .i_re       (dc_re),
      .i_im       (dc_im),
      .i_freeze   (freeze_r[DC_LATENCY]),
      .i_tracking (tracking_r[DC_LATENCY]),
      .i_shift    (agc_shift_r),
      .i_target   (agc_target_r),
      .o_valid    (agc_valid),
      .o_sample   (agc_sample),
      .o_saturated(agc_saturated),
      .o_gain     (o_agc_gain),
      .o_power    (o_power)
  );

  // Generate the carrier phase
  snf_frontend_nco #(
      .TRIG_W(TRIG_W)
  ) u_nco (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_freq (in_freq_r),
      .o_cos  (nco_cos),
      .o_sin  (nco_sin)
  );

  // Remove the carrier
  snf_frontend_mixer #(
      .TRIG_W(TRIG_W),
      .OUT_W (WIDE_W)
  ) u_mixer (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (agc_valid),
      .i_sample(agc_sample),
      .i_cos   (nco_cos),
      .i_sin   (nco_sin),
      .o_valid (mix_valid),
      .o_re    (mix_re),
      .o_im    (mix_im)
  );

  // Shape the chips
  snf_frontend_rrc #(
      .IN_W(WIDE_W)
  ) u_rrc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (mix_valid),
      .i_re       (mix_re),
      .i_im       (mix_im),
      .i_coef     (rrc_coef_r),
      .o_valid    (rrc_valid),
      .o_sample   (rrc_sample),
      .o_saturated(rrc_saturated)
  );

  // Count the outputs
  // The index is split in two halves with a registered carry, to avoid a
  // 48-bit carry chain in one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_low_r      <= '0;
      index_high_r     <= '0;
      index_low_last_r <= 1'b0;
    end else if (rrc_valid) begin
      index_low_r      <= index_low_r + HALF_INDEX_W'(1);
      index_low_last_r <= (index_low_r == HALF_INDEX_LAST - HALF_INDEX_W'(1));
      if (index_low_last_r) begin
        index_high_r <= index_high_r + HALF_INDEX_W'(1);
      end
    end
  end

  assign o_valid  = rrc_valid;
  assign o_sample = rrc_sample;
  assign o_index  = {index_high_r, index_low_r};

`ifndef SYNTHESIS
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_valid, o_sample, o_index, o_agc_gain, o_power}
  ));
  a_index_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> o_index == $past(
      o_index
  ) + INDEX_W'(1));
  a_index_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |=> o_index == $past(o_index));
  a_low_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    index_low_last_r == (index_low_r == HALF_INDEX_LAST));
  c_agc_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) agc_valid && agc_saturated);
  c_rrc_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rrc_valid && rrc_saturated);
`endif

endmodule
