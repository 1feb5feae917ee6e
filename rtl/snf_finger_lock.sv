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
    input  logic                     i_sub_valid,
    input  logic signed [DUMP_W-1:0] i_sub_re,
    input  logic signed [DUMP_W-1:0] i_sub_im,
    input  logic        [  SF_W-1:0] i_sub_chips,
    input  logic        [       7:0] i_dwell,
    input  logic        [      15:0] i_thresh,
    input  logic        [GAIN_W-1:0] i_target,
    input  logic        [       7:0] i_max,
    output logic        [       7:0] o_count
);

  localparam int CHIP_POWER_W = 24;
  localparam int SUM_W = 32;
  localparam int THRESH_W2 = 40;
  localparam int COUNT_W = 8;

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

  // Form the threshold
  logic [         31:0] thresh_product_r;
  logic [THRESH_W2-1:0] thresh_r;
  logic [          7:0] dwell;

  assign dwell = (i_dwell == '0) ? 8'd1 : i_dwell;

  always_ff @(posedge i_clk) begin
    thresh_product_r <= 32'(i_thresh) * 32'(i_target);
    thresh_r         <= THRESH_W2'(thresh_product_r) * THRESH_W2'(dwell);
  end

  // Add the sub-dump powers, saturating
  logic [SUM_W-1:0] sub_add;
  logic [  SUM_W:0] sub_total;

  assign sub_add = sub_valid ? SUM_W'(sub_power) : '0;

  // Sum both statistics over the lock dwell
  logic [SUM_W-1:0] sum_r;
  logic [SUM_W-1:0] sub_sum_r;
  logic [      7:0] dumps_r;
  logic             test_valid_r;
  logic [SUM_W-1:0] test_sum_r;
  logic [SUM_W-1:0] test_sub_sum_r;

  assign sub_total = {1'b0, sub_sum_r} + {1'b0, sub_add};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r          <= '0;
      sub_sum_r      <= '0;
      dumps_r        <= '0;
      test_valid_r   <= 1'b0;
      test_sum_r     <= '0;
      test_sub_sum_r <= '0;
    end else if (clear) begin
      sum_r        <= '0;
      sub_sum_r    <= '0;
      dumps_r      <= '0;
      test_valid_r <= 1'b0;
    end else begin
      test_valid_r <= 1'b0;
      if (dump_valid && (dumps_r + 8'd1 >= dwell)) begin
        test_valid_r   <= 1'b1;
        test_sum_r     <= sum_r + SUM_W'(dump_power);
        test_sub_sum_r <= sub_total[SUM_W] ? '1 : sub_total[SUM_W-1:0];
        sum_r          <= '0;
        sub_sum_r      <= '0;
        dumps_r        <= '0;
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

  // Compare both sums with the threshold
  // The sum of sub-dumps is chosen when the previous test saw it above the
  // dump sum, which is how a phase change inside the dumps shows. Only the
  // chosen sum can raise the counter, so a finger on a wrong code phase passes
  // no more often than with either sum alone. A test that only the other sum
  // passes holds the counter, because before symbol lock a data phase change
  // alone can make the chosen sum miss.
  logic dump_pass;
  logic sub_pass;
  logic pass_valid_r;
  logic pass_r;
  logic hold_r;
  logic use_sub_r;

  assign dump_pass = THRESH_W2'(test_sum_r) >= thresh_r;
  assign sub_pass  = THRESH_W2'(test_sub_sum_r) >= thresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= 1'b0;
      pass_r       <= 1'b0;
      hold_r       <= 1'b0;
      use_sub_r    <= 1'b0;
    end else if (clear) begin
      pass_valid_r <= 1'b0;
      use_sub_r    <= 1'b0;
    end else begin
      pass_valid_r <= test_valid_r;
      pass_r       <= use_sub_r ? sub_pass : dump_pass;
      hold_r       <= use_sub_r ? dump_pass : sub_pass;
      if (test_valid_r) begin
        use_sub_r <= test_sub_sum_r > test_sum_r;
      end
    end
  end

  // Count up on a pass, hold when only the other sum passes, count down on a miss
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_assign) begin
      count_r <= COUNT_W'((9'(i_max) + 9'd1) >> 1);
    end else if (i_release) begin
      count_r <= '0;
    end else if (pass_valid_r) begin
      if (pass_r) begin
        count_r <= (count_r >= i_max) ? i_max : count_r + COUNT_W'(1);
      end else if (!hold_r && count_r != '0) begin
        count_r <= count_r - COUNT_W'(1);
      end
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  default disable iff (!i_rst_n);

  // The last sub-dump of a dump leaves with the dump
  a_sub_with_dump :
  assert property (@(posedge i_clk) dump_valid |-> sub_valid);

  // Counter never passes its ceiling on a pass
  a_count_max :
  assert property (@(posedge i_clk) (pass_valid_r && pass_r && !clear) |=> count_r <= $past(i_max));

  a_known_count :
  assert property (@(posedge i_clk) !$isunknown(o_count));
`endif

endmodule
