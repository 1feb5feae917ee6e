// Finger lock detector

module snf_finger_lock
  import snf_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_assign,
    input  logic                     i_release,
    input  logic                     i_valid,
    input  logic signed [DUMP_W-1:0] i_prompt_re,
    input  logic signed [DUMP_W-1:0] i_prompt_im,
    input  logic        [  SF_W-1:0] i_chips,
    input  logic                     i_locked,
    input  logic                     i_sub_valid,
    input  logic signed [DUMP_W-1:0] i_sub_re,
    input  logic signed [DUMP_W-1:0] i_sub_im,
    input  logic        [  SF_W-1:0] i_sub_chips,
    input  logic        [  SF_W-1:0] i_dump_chips,
    input  logic        [  SF_W-1:0] i_sub_limit,
    input  logic        [  SF_W-1:0] i_sf,
    input  logic        [       7:0] i_dwell,
    input  logic        [      15:0] i_thresh,
    input  logic        [GAIN_W-1:0] i_target,
    input  logic        [       7:0] i_max,
    output logic        [       7:0] o_count,
    output logic                     o_faint
);

  localparam int CHIP_POWER_W = 24;
  localparam int SUM_W = 32;
  localparam int THRESH_W2 = 40;
  localparam int COUNT_W = 8;
  localparam int POWER_STAGES = 7;
  localparam int WINDOW_W = 24;
  localparam int TIER_W = 2;
  localparam int UNIT_W = 32;
  localparam int HALF_W = UNIT_W / 2;
  localparam int PART_W = HALF_W + COUNT_W;

  // AGC target power in the 8.8 threshold
  localparam int THRESH_FRAC_W = 8;
  localparam logic [15:0] THRESH_ONE = 16'(1 << THRESH_FRAC_W);

  // Chips a lock test covers at least before and after symbol lock
  localparam logic [WINDOW_W-1:0] TEST_CHIPS = WINDOW_W'(256);
  localparam logic [WINDOW_W-1:0] SYMBOL_TEST_CHIPS = WINDOW_W'(32);

  // Shortest sub-dump that tells a path through a phase change from a wrong code phase
  localparam logic [SF_W-1:0] SHORT_SUB_CHIPS = SF_W'(4);

  // Threshold tiers of the sub-dump sum
  localparam logic [TIER_W-1:0] TIER_FULL = TIER_W'(0);
  localparam logic [TIER_W-1:0] TIER_HALF = TIER_W'(1);
  localparam logic [TIER_W-1:0] TIER_QUARTER = TIER_W'(2);

  logic clear;

  assign clear = i_assign | i_release;

  // Power per chip of every dump and of every sub-dump
  logic                    dump_valid;
  logic [CHIP_POWER_W-1:0] dump_power;
  logic                    sub_valid;
  logic [CHIP_POWER_W-1:0] sub_power;

  snf_finger_power #(
      .CHIP_POWER_W(CHIP_POWER_W)
  ) u_dump_power (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_valid(i_valid),
      .i_re   (i_prompt_re),
      .i_im   (i_prompt_im),
      .i_chips(i_chips),
      .o_valid(dump_valid),
      .o_power(dump_power)
  );

  snf_finger_power #(
      .CHIP_POWER_W(CHIP_POWER_W)
  ) u_sub_power (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_valid(i_sub_valid),
      .i_re   (i_sub_re),
      .i_im   (i_sub_im),
      .i_chips(i_sub_chips),
      .o_valid(sub_valid),
      .o_power(sub_power)
  );

  // Find where each lock test ends, as the dumps enter the power pipelines.
  // Before symbol lock a test covers at least TEST_CHIPS chips, counted as
  // dump_chips per dump, and the tier of its sub-dump threshold follows the
  // sub-dump lengths it covers. After symbol lock it covers at least
  // SYMBOL_TEST_CHIPS, counted as sf per dump, because a single symbol dump
  // below SF 8 cannot tell a path from a wrong code phase. A test that ends
  // with a symbol-locked dump is mixed when it holds an earlier dump, or
  // follows one, closed before symbol lock, because the first symbol-locked
  // dump opened before it. A test that ends before symbol lock with sub-dumps
  // under SHORT_SUB_CHIPS is blind, because a phase change can leave the path
  // no more power than a wrong code phase. Neither kind lowers the counter.
  logic [         7:0] dwell;
  logic [WINDOW_W-1:0] reach_r;
  logic [WINDOW_W-1:0] symbol_reach_r;
  logic [WINDOW_W-1:0] half_reach_r;
  logic [WINDOW_W-1:0] quarter_reach_r;
  logic [WINDOW_W-1:0] sixteen_subs;
  logic [WINDOW_W-1:0] sixty_four_subs;

  assign dwell           = (i_dwell == '0) ? 8'd1 : i_dwell;
  assign sixteen_subs    = WINDOW_W'(i_sub_limit) << 4;
  assign sixty_four_subs = WINDOW_W'(i_sub_limit) << 6;

  always_ff @(posedge i_clk) begin
    reach_r <= (WINDOW_W'(i_dump_chips) >= TEST_CHIPS) ? '0 : TEST_CHIPS - WINDOW_W'(i_dump_chips);
    symbol_reach_r <= (WINDOW_W'(i_sf) >= SYMBOL_TEST_CHIPS) ? '0 :
        SYMBOL_TEST_CHIPS - WINDOW_W'(i_sf);
    half_reach_r <= (WINDOW_W'(i_dump_chips) >= sixteen_subs) ? '0 :
        sixteen_subs - WINDOW_W'(i_dump_chips);
    quarter_reach_r <= (WINDOW_W'(i_dump_chips) >= sixty_four_subs) ? '0 :
        sixty_four_subs - WINDOW_W'(i_dump_chips);
  end

  logic [         7:0] window_dumps_r;
  logic [WINDOW_W-1:0] window_chips_r;
  logic                window_unlocked_r;
  logic                last;
  logic                mixed;
  logic                blind;
  logic [  TIER_W-1:0] tier;

  assign last  = (window_dumps_r + 8'd1 >= dwell) &&
      (window_chips_r >= (i_locked ? symbol_reach_r : reach_r));
  assign mixed = i_locked && window_unlocked_r;
  assign blind = !i_locked && (i_sub_limit < SHORT_SUB_CHIPS);

  always_comb begin
    tier = TIER_FULL;
    if (!i_locked && window_chips_r >= quarter_reach_r) tier = TIER_QUARTER;
    else if (!i_locked && window_chips_r >= half_reach_r) tier = TIER_HALF;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      window_dumps_r    <= '0;
      window_chips_r    <= '0;
      window_unlocked_r <= 1'b0;
    end else if (i_valid) begin
      window_dumps_r    <= last ? '0 : window_dumps_r + 8'd1;
      window_chips_r    <= last ? '0 :
          window_chips_r + WINDOW_W'(i_locked ? i_sf : i_dump_chips);
      window_unlocked_r <= last ? !i_locked : (window_unlocked_r || !i_locked);
    end
  end

  // Carry the test end and tier alongside the power pipelines
  logic              tag_valid_r[POWER_STAGES];
  logic              tag_last_r [POWER_STAGES];
  logic              tag_hold_r [POWER_STAGES];
  logic [TIER_W-1:0] tag_tier_r [POWER_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      for (int s = 0; s < POWER_STAGES; s++) begin
        tag_valid_r[s] <= 1'b0;
        tag_last_r[s]  <= 1'b0;
        tag_hold_r[s]  <= 1'b0;
        tag_tier_r[s]  <= TIER_FULL;
      end
    end else begin
      tag_valid_r[0] <= i_valid;
      tag_last_r[0]  <= i_valid && last;
      tag_hold_r[0]  <= mixed || blind;
      tag_tier_r[0]  <= tier;
      for (int s = 1; s < POWER_STAGES; s++) begin
        tag_valid_r[s] <= tag_valid_r[s-1];
        tag_last_r[s]  <= tag_last_r[s-1];
        tag_hold_r[s]  <= tag_hold_r[s-1];
        tag_tier_r[s]  <= tag_tier_r[s-1];
      end
    end
  end

  // Form the threshold per dump of each tier
  // The lower tiers halve and quarter the excess over the AGC target power.
  // They apply only to a threshold above that power.
  logic [UNIT_W-1:0] full_unit_r;
  logic [UNIT_W-1:0] half_unit_r;
  logic [UNIT_W-1:0] quarter_unit_r;
  logic              above_floor_r;
  logic [UNIT_W-1:0] floor_unit;

  assign floor_unit = UNIT_W'(i_target) << THRESH_FRAC_W;

  // Keep a copy of the threshold per finger. The fingers share their
  // configuration, and Yosys otherwise merges the four copies into one flop
  // that loads every finger's threshold multiplies.
  (* keep *)
  always_ff @(posedge i_clk) begin
    full_unit_r <= UNIT_W'(i_thresh) * UNIT_W'(i_target);
  end

  always_ff @(posedge i_clk) begin
    above_floor_r  <= i_thresh > THRESH_ONE;
    half_unit_r    <= UNIT_W'(((UNIT_W + 1)'(full_unit_r) + (UNIT_W + 1)'(floor_unit)) >> 1);
    quarter_unit_r <= UNIT_W'(((UNIT_W + 1)'(half_unit_r) + (UNIT_W + 1)'(floor_unit)) >> 1);
  end

  logic [UNIT_W-1:0] sub_unit;

  // Pick the sub-dump threshold per dump of the tier
  always_comb begin
    sub_unit = full_unit_r;
    if (above_floor_r && tag_tier_r[POWER_STAGES-1] == TIER_HALF) sub_unit = half_unit_r;
    if (above_floor_r && tag_tier_r[POWER_STAGES-1] == TIER_QUARTER) sub_unit = quarter_unit_r;
  end

  // Add the sub-dump powers, saturating
  logic [SUM_W-1:0] sub_add;
  logic [  SUM_W:0] sub_total;

  assign sub_add = sub_valid ? SUM_W'(sub_power) : '0;

  // Sum both statistics over the test and start scaling the thresholds by its dumps
  logic              test_end;
  logic [ SUM_W-1:0] sum_r;
  logic [ SUM_W-1:0] sub_sum_r;
  logic [       7:0] dumps_r;
  logic              test_valid_r;
  logic              test_hold_r;
  logic [ SUM_W-1:0] test_sum_r;
  logic [ SUM_W-1:0] test_sub_sum_r;
  logic [PART_W-1:0] test_low_r;
  logic [PART_W-1:0] test_high_r;
  logic [PART_W-1:0] test_sub_low_r;
  logic [PART_W-1:0] test_sub_high_r;
  logic [PART_W-1:0] test_floor_r;

  assign test_end  = dump_valid && tag_last_r[POWER_STAGES-1];
  assign sub_total = {1'b0, sub_sum_r} + {1'b0, sub_add};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r           <= '0;
      sub_sum_r       <= '0;
      dumps_r         <= 8'd1;
      test_valid_r    <= 1'b0;
      test_hold_r     <= 1'b0;
      test_sum_r      <= '0;
      test_sub_sum_r  <= '0;
      test_low_r      <= '0;
      test_high_r     <= '0;
      test_sub_low_r  <= '0;
      test_sub_high_r <= '0;
      test_floor_r    <= '0;
    end else if (clear) begin
      sum_r        <= '0;
      sub_sum_r    <= '0;
      dumps_r      <= 8'd1;
      test_valid_r <= 1'b0;
    end else begin
      test_valid_r <= 1'b0;
      if (test_end) begin
        test_valid_r    <= 1'b1;
        test_hold_r     <= tag_hold_r[POWER_STAGES-1];
        test_sum_r      <= sum_r + SUM_W'(dump_power);
        test_sub_sum_r  <= sub_total[SUM_W] ? '1 : sub_total[SUM_W-1:0];
        test_low_r      <= PART_W'(full_unit_r[HALF_W-1:0]) * PART_W'(dumps_r);
        test_high_r     <= PART_W'(full_unit_r[UNIT_W-1:HALF_W]) * PART_W'(dumps_r);
        test_sub_low_r  <= PART_W'(sub_unit[HALF_W-1:0]) * PART_W'(dumps_r);
        test_sub_high_r <= PART_W'(sub_unit[UNIT_W-1:HALF_W]) * PART_W'(dumps_r);
        test_floor_r    <= PART_W'(i_target) * PART_W'(dumps_r);
        sum_r           <= '0;
        sub_sum_r       <= '0;
        dumps_r         <= 8'd1;
      end else begin
        if (dump_valid) begin
          sum_r   <= sum_r + SUM_W'(dump_power);
          dumps_r <= dumps_r + 8'd1;
        end
        if (sub_valid) begin
          sub_sum_r <= sub_total[SUM_W] ? '1 : sub_total[SUM_W-1:0];
        end
      end
    end
  end

  // Scale both thresholds by the dumps of the test
  // Each threshold is multiplied in two 16-bit halves as the test ends, and
  // the halves are added in the next cycle. The sums and the hold move along
  // with them, because the next test can end in that cycle.
  logic                 check_valid_r;
  logic                 check_hold_r;
  logic [    SUM_W-1:0] check_sum_r;
  logic [    SUM_W-1:0] check_sub_sum_r;
  logic [THRESH_W2-1:0] thresh_r;
  logic [THRESH_W2-1:0] sub_thresh_r;
  logic [THRESH_W2-1:0] floor_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= test_valid_r;
    end
    check_hold_r    <= test_hold_r;
    check_sum_r     <= test_sum_r;
    check_sub_sum_r <= test_sub_sum_r;
    thresh_r        <= (THRESH_W2'(test_high_r) << HALF_W) + THRESH_W2'(test_low_r);
    sub_thresh_r    <= (THRESH_W2'(test_sub_high_r) << HALF_W) + THRESH_W2'(test_sub_low_r);
    floor_r         <= THRESH_W2'(test_floor_r) << THRESH_FRAC_W;
  end

  // Compare both sums with their thresholds
  // The sum of sub-dumps is chosen when the previous test saw it above the
  // dump sum, which is how a phase change inside the dumps shows. Only the
  // chosen sum can raise the counter, so a finger on a wrong code phase passes
  // no more often than with either sum alone. A test that only the other sum
  // passes holds the counter, because before symbol lock a data phase change
  // alone can make the chosen sum miss. A mixed or blind test also holds on a
  // miss.
  logic dump_pass;
  logic sub_pass;
  logic pass_valid_r;
  logic pass_r;
  logic hold_r;
  logic use_sub_r;
  logic below_floor_r;

  assign dump_pass = THRESH_W2'(check_sum_r) >= thresh_r;
  assign sub_pass  = THRESH_W2'(check_sub_sum_r) >= sub_thresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r  <= 1'b0;
      pass_r        <= 1'b0;
      hold_r        <= 1'b0;
      use_sub_r     <= 1'b0;
      below_floor_r <= 1'b0;
    end else if (clear) begin
      pass_valid_r <= 1'b0;
      use_sub_r    <= 1'b0;
    end else begin
      pass_valid_r <= check_valid_r;
      pass_r <= use_sub_r ? sub_pass : dump_pass;
      hold_r <= check_hold_r || (use_sub_r ? dump_pass : sub_pass);
      below_floor_r <= (THRESH_W2'(check_sum_r) < floor_r) && (THRESH_W2'(check_sub_sum_r) < floor_r);
      if (check_valid_r) begin
        use_sub_r <= check_sub_sum_r > check_sum_r;
      end
    end
  end

  // Count up on a pass, hold when only the other sum passes, count down on a miss
  // A miss with both sums below the AGC target power is marked faint. Noise alone gives about half
  // that power, while a path that passes most of its tests seldom falls so low.
  logic [COUNT_W-1:0] count_r;
  logic               faint_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      faint_r <= 1'b0;
    end else if (i_assign) begin
      count_r <= COUNT_W'((9'(i_max) + 9'd1) >> 1);
      faint_r <= 1'b0;
    end else if (i_release) begin
      count_r <= '0;
      faint_r <= 1'b0;
    end else if (pass_valid_r) begin
      faint_r <= !pass_r && !hold_r && below_floor_r;
      if (pass_r) begin
        count_r <= (count_r >= i_max) ? i_max : count_r + COUNT_W'(1);
      end else if (!hold_r && count_r != '0) begin
        count_r <= count_r - COUNT_W'(1);
      end
    end
  end

  assign o_count = count_r;
  assign o_faint = faint_r;

`ifndef SYNTHESIS
  default disable iff (!i_rst_n);

  // The last sub-dump of a dump leaves with the dump
  a_sub_with_dump :
  assert property (@(posedge i_clk) dump_valid |-> sub_valid);

  // Test ends travel with their dumps
  a_tag_with_dump :
  assert property (@(posedge i_clk) tag_valid_r[POWER_STAGES-1] == dump_valid);

  // Counter never passes its ceiling on a pass
  a_count_max :
  assert property (@(posedge i_clk) (pass_valid_r && pass_r && !clear) |=> count_r <= $past(i_max));

  a_known_count :
  assert property (@(posedge i_clk) !$isunknown(o_count));
`endif

endmodule
