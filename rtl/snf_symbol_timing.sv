// Sunfish-DSSS symbol timing loop

module snf_symbol_timing
  import snf_pkg::*;
#(
    parameter int TAU_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_enable,
    input logic [3:0] i_stl_shift,
    input logic [5:0] i_stl_limit,

    // Timing error of a data symbol with a transition
    input logic                          i_update_valid,
    input logic        [SYM_INDEX_W-1:0] i_update_index,
    input logic signed [      TAU_W-1:0] i_update_tau,
    input logic        [SYM_INDEX_W-1:0] i_high_index,

    // One-chip steps
    output logic o_step_valid,
    output logic o_step_later
);

  localparam int FRACTION_W = 8;
  localparam int LOOP_W = 16;
  localparam int STEPS_W = 8;
  localparam int BLANK_SYMBOLS = 3;
  localparam logic signed [LOOP_W:0] LOOP_MAX = (LOOP_W + 1)'((1 << (LOOP_W - 1)) - 1);

  logic signed [LOOP_W-1:0] phase_r;
  logic signed [STEPS_W-1:0] pending_r;
  logic [SYM_INDEX_W-1:0] blank_until_r;
  logic blank_r;
  logic accept;
  logic [SYM_INDEX_W-1:0] since_blank;

  // Skip symbols measured before the last steps took effect
  assign since_blank = i_update_index - blank_until_r;
  assign accept = i_enable && i_update_valid && (!blank_r || !since_blank[SYM_INDEX_W-1]);

  // Leak the phase between updates. A pure integrator lets the noise walk
  // the phase to a whole chip on a boundary that is already right, so the
  // leak makes the loop step only on a mean error above half a chip.
  logic signed [LOOP_W-1:0] kept_r;
  logic [4:0] leak_shift;

  assign leak_shift = 5'(i_stl_shift) + 5'd1;

  always_ff @(posedge i_clk) begin
    kept_r <= phase_r - (phase_r >>> leak_shift);
  end

  // Add the error with saturation
  logic signed [  LOOP_W:0] sum_wide;
  logic signed [LOOP_W-1:0] sum;

  assign sum_wide = (LOOP_W + 1)'(kept_r) + (LOOP_W + 1)'(i_update_tau);

  always_comb begin
    if (sum_wide > LOOP_MAX) sum = LOOP_W'(LOOP_MAX);
    else if (sum_wide < -LOOP_MAX) sum = -LOOP_W'(LOOP_MAX);
    else sum = sum_wide[LOOP_W-1:0];
  end

  // Take whole chips towards zero, up to the limit
  logic signed [STEPS_W-1:0] floor_chips;
  logic signed [STEPS_W-1:0] whole;
  logic signed [STEPS_W-1:0] limit;
  logic signed [STEPS_W-1:0] steps;
  logic signed [STEPS_W-1:0] remainder_chips;

  assign floor_chips = sum[LOOP_W-1:FRACTION_W];
  assign whole = (sum < 0 && sum[FRACTION_W-1:0] != '0) ? floor_chips + 1'b1 : floor_chips;
  assign limit = STEPS_W'(i_stl_limit);
  assign steps = (whole > limit) ? limit : (whole < -limit) ? -limit : whole;
  assign remainder_chips = floor_chips - steps;

  // Step towards zero, one chip per cycle
  logic step_now;
  logic signed [STEPS_W-1:0] step_value;

  assign step_now   = pending_r != '0;
  assign step_value = step_now ? ((pending_r > 0) ? STEPS_W'(1) : -STEPS_W'(1)) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      phase_r <= '0;
      pending_r <= '0;
      blank_r <= 1'b0;
      o_step_valid <= 1'b0;
      o_step_later <= 1'b0;
    end else begin
      o_step_valid <= step_now;
      o_step_later <= pending_r > 0;
      if (accept) begin
        phase_r   <= {remainder_chips, sum[FRACTION_W-1:0]};
        pending_r <= pending_r - step_value + steps;
        if (steps != '0) begin
          blank_r <= 1'b1;
          blank_until_r <= i_high_index + SYM_INDEX_W'(BLANK_SYMBOLS);
        end
      end else begin
        pending_r <= pending_r - step_value;
      end
    end
  end

`ifndef SYNTHESIS
  a_updates_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable) accept |=> !accept)
  else $error("snf_symbol_timing: updates in consecutive cycles");

  a_pending_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= 64 && pending_r >= -64)
  else $error("snf_symbol_timing: %0d steps pending", pending_r);

  a_step_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_step_valid))
  else $error("snf_symbol_timing: unknown step");
`endif

endmodule
