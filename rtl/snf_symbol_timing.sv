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
    input logic        [   CORDIC_W-1:0] i_update_mag,
    input logic        [SYM_INDEX_W-1:0] i_high_index,

    // One-chip steps, and a step that can go out in the next cycle
    output logic o_step_valid,
    output logic o_step_later,
    output logic o_step_due
);

  localparam int SUM_W = 32;
  localparam int FRACTION_W = 8;
  localparam int SPREAD_W = 32;
  localparam int SQUARE_SHIFT = 4;
  localparam int COUNT_W = 6;
  localparam int WINDOW_LOG = 5;
  localparam int WARM_UP = 8;
  localparam int STEPS_W = 8;
  localparam int BLANK_SYMBOLS = 3;
  localparam int MEAN_LOG = 4;
  localparam int FAINT_LOG = 2;
  localparam int MEAN_W = CORDIC_W + MEAN_LOG;
  localparam logic [SUM_W-1:0] SUM_CAP = SUM_W'(1) << 30;
  localparam logic [SUM_W-1:0] FLOOR = SUM_W'(128) << FRACTION_W;

  logic signed [SUM_W-1:0] later_r;
  logic signed [SUM_W-1:0] earlier_r;
  logic signed [SUM_W-1:0] later_kept_r;
  logic signed [SUM_W-1:0] earlier_kept_r;
  logic signed [STEPS_W-1:0] pending_r;
  logic [SYM_INDEX_W-1:0] blank_until_r;
  logic blank_r;
  logic accept;
  logic decide_r;
  logic [SYM_INDEX_W-1:0] since_blank;

  // Average the product magnitude of the updates taken
  logic [MEAN_W-1:0] mean_r;
  logic [MEAN_W-1:0] mean_kept_r;
  logic faint;

  always_ff @(posedge i_clk) begin
    mean_kept_r <= mean_r - (mean_r >> MEAN_LOG);
  end

  // Skip a symbol whose magnitude has fallen below a quarter of the average.
  // The error is normalized by the symbol's own energy, so on the noise of a
  // fade a single update can reach the step threshold before the lock tests
  // see the fade.
  assign faint = {i_update_mag, (MEAN_LOG + FAINT_LOG)'(0)} < (MEAN_W + FAINT_LOG)'(mean_r);

  // Skip symbols measured before the last step took effect
  assign since_blank = i_update_index - blank_until_r;
  assign accept = i_enable && i_update_valid && !faint && (!blank_r || !since_blank[SYM_INDEX_W-1]);

  // Widen the error to the sums' 1/256 units
  logic signed [SUM_W-1:0] tau_wide;

  assign tau_wide = SUM_W'(i_update_tau) <<< FRACTION_W;

  // Take the difference of consecutive errors, in which a constant error cancels
  logic signed [TAU_W-1:0] last_tau_r;
  logic last_valid_r;
  logic signed [TAU_W-1:0] difference_r;
  logic difference_valid_r;
  logic [2*TAU_W-1:0] square_r;
  logic square_valid_r;

  always_ff @(posedge i_clk) begin
    difference_r <= i_update_tau - last_tau_r;
    square_r <= (2 * TAU_W)'($signed(difference_r) * $signed(difference_r));
  end

  // Sum the squared differences, with a leak from the 33rd on
  logic [SPREAD_W-1:0] noise_r;
  logic [SPREAD_W-1:0] noise_kept_r;
  logic [ COUNT_W-1:0] count_r;
  logic                window_full;

  assign window_full = count_r >= COUNT_W'(1 << WINDOW_LOG);

  always_ff @(posedge i_clk) begin
    noise_kept_r <= window_full ? noise_r - (noise_r >> WINDOW_LOG) : noise_r;
  end

  // Scale the noise threshold by the count of differences
  // The sums are shifted by 7 - m here and by stl_shift below, which together
  // make the threshold shift stl_shift + 7 - m.
  logic [2:0] count_shift;
  logic       warm;

  always_comb begin
    if (window_full) count_shift = 3'd2;
    else if (count_r >= 6'd16) count_shift = 3'd3;
    else count_shift = 3'd4;
  end

  assign warm = count_r >= COUNT_W'(WARM_UP);

  // Compare the sums with the noise at every gain shift
  // The shift arrives late from the configuration port, so every shift has
  // its own compare on the registered sums and stl_shift only selects a
  // result. A negative sum never hits, so the shifts are taken unsigned.
  localparam int GAIN_SHIFTS = 16;

  logic [      SUM_W-1:0] later_base;
  logic [      SUM_W-1:0] earlier_base;
  logic [GAIN_SHIFTS-1:0] later_above;
  logic [GAIN_SHIFTS-1:0] earlier_above;

  assign later_base   = SUM_W'(later_r) >> count_shift;
  assign earlier_base = SUM_W'(earlier_r) >> count_shift;

  for (genvar shift = 0; shift < GAIN_SHIFTS; shift++) begin : g_gain_shift
    assign later_above[shift]   = (later_base >> shift) >= noise_r;
    assign earlier_above[shift] = (earlier_base >> shift) >= noise_r;
  end

  // Decide on the sums of the last update
  logic later_hit;
  logic earlier_hit;
  logic allowed;
  logic step_up;
  logic step_down;

  assign later_hit = !later_r[SUM_W-1] && SUM_W'(later_r) >= FLOOR && later_above[i_stl_shift];
  assign earlier_hit = !earlier_r[SUM_W-1] && SUM_W'(earlier_r) >= FLOOR &&
      earlier_above[i_stl_shift];
  assign allowed = decide_r && warm && i_stl_limit != '0;
  assign step_up = allowed && later_hit;
  assign step_down = allowed && !later_hit && earlier_hit;

  // Keep each sum at zero or above, then take off half a chip
  logic [SUM_W-1:0] half_chip;
  logic signed [SUM_W-1:0] later_kept;
  logic signed [SUM_W-1:0] earlier_kept;

  assign half_chip = SUM_W'(1) << (5'd15 - 5'(i_stl_shift));

  function automatic logic signed [SUM_W-1:0] kept(logic signed [SUM_W-1:0] sum,
                                                   logic [SUM_W-1:0] half);
    logic [SUM_W-1:0] held;
    if (sum[SUM_W-1]) held = '0;
    else if (SUM_W'(sum) > SUM_CAP) held = SUM_CAP;
    else held = SUM_W'(sum);
    return $signed(held - half);
  endfunction

  assign later_kept   = kept(later_r, half_chip);
  assign earlier_kept = kept(earlier_r, half_chip);

  // Send a new step at once and queued ones first, one chip per cycle
  logic signed [STEPS_W-1:0] decided;
  logic signed [STEPS_W-1:0] step_value;

  assign decided = step_up ? STEPS_W'(1) : step_down ? -STEPS_W'(1) : '0;

  always_comb begin
    if (pending_r > 0) step_value = STEPS_W'(1);
    else if (pending_r < 0) step_value = -STEPS_W'(1);
    else step_value = decided;
  end

  assign o_step_due = decide_r || pending_r != '0;

  // Form the queue after each decision
  // A new step joins a non-empty queue, and an empty queue stays empty
  // because the step goes out at once. The three sums are formed before the
  // decision, which then only selects one.
  logic signed [STEPS_W-1:0] queue_kept;
  logic signed [STEPS_W-1:0] queue_up;
  logic signed [STEPS_W-1:0] queue_down;
  logic signed [STEPS_W-1:0] pending_nxt;

  assign queue_kept = (pending_r > 0) ? pending_r - STEPS_W'(1) :
      (pending_r < 0) ? pending_r + STEPS_W'(1) : '0;
  assign queue_up = queue_kept + STEPS_W'(1);
  assign queue_down = queue_kept - STEPS_W'(1);

  always_comb begin
    if (pending_r == '0) pending_nxt = '0;
    else if (step_up) pending_nxt = queue_up;
    else if (step_down) pending_nxt = queue_down;
    else pending_nxt = queue_kept;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      later_r <= '0;
      earlier_r <= '0;
      later_kept_r <= -$signed(half_chip);
      earlier_kept_r <= -$signed(half_chip);
      last_valid_r <= 1'b0;
      difference_valid_r <= 1'b0;
      square_valid_r <= 1'b0;
      noise_r <= '0;
      count_r <= '0;
      mean_r <= '0;
      decide_r <= 1'b0;
      pending_r <= '0;
      blank_r <= 1'b0;
      o_step_valid <= 1'b0;
      o_step_later <= 1'b0;
    end else begin
      o_step_valid <= step_value != '0;
      o_step_later <= step_value > 0;
      decide_r <= accept;
      difference_valid_r <= accept && last_valid_r;
      square_valid_r <= difference_valid_r;
      pending_r <= pending_nxt;

      if (accept) begin
        mean_r <= mean_kept_r + MEAN_W'(i_update_mag);
        later_r <= later_kept_r + tau_wide;
        earlier_r <= earlier_kept_r - tau_wide;
        last_tau_r <= i_update_tau;
        last_valid_r <= 1'b1;
      end

      if (decide_r) begin
        later_kept_r   <= (step_up || step_down) ? -$signed(half_chip) : later_kept;
        earlier_kept_r <= (step_up || step_down) ? -$signed(half_chip) : earlier_kept;
      end

      if (step_up || step_down) begin
        last_valid_r <= 1'b0;
        blank_r <= 1'b1;
        blank_until_r <= i_high_index + SYM_INDEX_W'(BLANK_SYMBOLS);
      end

      if (square_valid_r) begin
        noise_r <= noise_kept_r + SPREAD_W'(square_r >> SQUARE_SHIFT);
        if (!window_full) count_r <= count_r + 1'b1;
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
