// Finger delay-locked loop filter

module snf_finger_loop
  import snf_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_valid,
    input  logic signed [ DISC_W-1:0] i_disc,
    input  logic        [        3:0] i_shift,
    input  logic        [        4:0] i_k1,
    input  logic        [        4:0] i_k2,
    input  logic        [ FREQ_W-1:0] i_base_freq,
    output logic                      o_step,
    output logic signed [PHASE_W-1:0] o_phase_step,
    output logic                      o_freq_valid,
    output logic        [ FREQ_W-1:0] o_freq
);

  localparam int WIDE_W = DISC_W + 18;
  localparam int PROP_SHIFT = 16;
  localparam int INTEG_SHIFT = 11;
  localparam int CORR_W = FREQ_W + 1;

  // Steps stay under a quarter chip, so a step and a nudge piece together
  // stay under half a chip.
  localparam logic signed [WIDE_W-1:0] STEP_MAX = WIDE_W'((1 << (PHASE_W - 2)) - 1);
  localparam logic signed [CORR_W-1:0] CORR_MAX = CORR_W'(1 << 24);

  // Scale the discriminator by both gains and the dump's weight
  logic        [        5:0] prop_shift;
  logic        [        5:0] integ_shift;
  logic signed [ WIDE_W-1:0] prop_wide;
  logic signed [ CORR_W-1:0] integ_wide;
  logic                      step_r;
  logic signed [PHASE_W-1:0] step_value_r;
  logic                      integ_valid_r;
  logic signed [ CORR_W-1:0] integ_r;

  assign prop_shift  = 6'(i_k1) + 6'(i_shift);
  assign integ_shift = 6'(i_k2) + 6'(i_shift);
  assign prop_wide   = (WIDE_W'(i_disc) <<< PROP_SHIFT) >>> prop_shift;
  assign integ_wide  = (CORR_W'(i_disc) <<< INTEG_SHIFT) >>> integ_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r        <= 1'b0;
      step_value_r  <= '0;
      integ_valid_r <= 1'b0;
      integ_r       <= '0;
    end else if (i_clear) begin
      step_r        <= 1'b0;
      integ_valid_r <= 1'b0;
    end else begin
      step_r        <= i_valid && (i_k1 != '0);
      integ_valid_r <= i_valid && (i_k2 != '0);
      if (prop_wide > STEP_MAX) begin
        step_value_r <= PHASE_W'(STEP_MAX);
      end else if (prop_wide < -STEP_MAX) begin
        step_value_r <= PHASE_W'(-STEP_MAX);
      end else begin
        step_value_r <= PHASE_W'(prop_wide);
      end
      integ_r <= integ_wide;
    end
  end

  // Integrate the frequency correction
  // The sum is registered before the limit, because the add and the limit compares do not fit one
  // cycle. Dumps are at least 8 cycles apart, so the next sum always sees the limited value.
  logic signed [CORR_W-1:0] corr_r;
  logic signed [  CORR_W:0] corr_sum_r;
  logic                     sum_valid_r;
  logic                     corr_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r       <= '0;
      corr_sum_r   <= '0;
      sum_valid_r  <= 1'b0;
      corr_valid_r <= 1'b0;
    end else if (i_clear) begin
      corr_r       <= '0;
      sum_valid_r  <= 1'b0;
      corr_valid_r <= 1'b0;
    end else begin
      sum_valid_r  <= integ_valid_r;
      corr_valid_r <= sum_valid_r;
      if (integ_valid_r) corr_sum_r <= (CORR_W + 1)'(corr_r) + (CORR_W + 1)'(integ_r);
      if (sum_valid_r) begin
        if (corr_sum_r > (CORR_W + 1)'(CORR_MAX)) begin
          corr_r <= CORR_MAX;
        end else if (corr_sum_r < -(CORR_W + 1)'(CORR_MAX)) begin
          corr_r <= -CORR_MAX;
        end else begin
          corr_r <= CORR_W'(corr_sum_r);
        end
      end
    end
  end

  // Add the base increment
  logic              freq_valid_r;
  logic [FREQ_W-1:0] freq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_valid_r <= 1'b0;
      freq_r       <= '0;
    end else if (i_clear) begin
      freq_valid_r <= 1'b0;
    end else begin
      freq_valid_r <= corr_valid_r;
      freq_r       <= i_base_freq + FREQ_W'(corr_r);
    end
  end

  assign o_step       = step_r;
  assign o_phase_step = step_value_r;
  assign o_freq_valid = freq_valid_r;
  assign o_freq       = freq_r;

`ifndef SYNTHESIS
  default disable iff (!i_rst_n); a_step_limit :
  assert property (@(posedge i_clk) o_step |->
      (o_phase_step <= PHASE_W'(STEP_MAX)) && (o_phase_step >= PHASE_W'(-STEP_MAX)));

  a_corr_limit :
  assert property (@(posedge i_clk) (corr_r <= CORR_MAX) && (corr_r >= -CORR_MAX));

  a_known :
  assert property (@(posedge i_clk) !$isunknown({o_step, o_freq_valid}));

  a_sum_spacing :
  assert property (@(posedge i_clk) integ_valid_r |-> !sum_valid_r);
`endif

endmodule
