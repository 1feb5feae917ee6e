// Frontend automatic gain control

module snf_frontend_agc
  import snf_pkg::*;
#(
    parameter int IN_W = SAMPLE_W + 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_re,
    input  logic signed [   IN_W-1:0] i_im,
    input  logic                      i_freeze,
    input  logic                      i_tracking,
    input  logic        [        3:0] i_shift,
    input  logic        [ GAIN_W-1:0] i_target,
    output logic                      o_valid,
    output sample_t                   o_sample,
    output logic                      o_saturated,
    output logic        [ GAIN_W-1:0] o_gain,
    output logic        [POWER_W-1:0] o_power
);

  // Block and gain formats
  localparam int POS_W = 4;
  localparam logic [POS_W-1:0] POS_LAST = '1;
  localparam logic [POS_W-1:0] POS_UPDATE = POS_W'(8);
  localparam int GAIN_FRAC = 12;
  localparam int GAIN_EXTRA = 8;
  localparam int GAIN_FULL_W = GAIN_W + GAIN_EXTRA;
  localparam logic [GAIN_FULL_W-1:0] GAIN_UNITY = GAIN_FULL_W'(1) << (GAIN_FRAC + GAIN_EXTRA);
  localparam logic [GAIN_FULL_W-1:0] GAIN_MIN = GAIN_UNITY >> 4;
  localparam logic [GAIN_FULL_W-1:0] GAIN_MAX = '1;

  // Datapath widths
  localparam int PROD_W = IN_W + GAIN_W + 1;
  localparam logic signed [PROD_W-1:0] PROD_HALF = PROD_W'(1) <<< (GAIN_FRAC - 1);
  localparam int SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int PSUM_W = SQUARE_W + 1;
  localparam int BLOCK_SUM_W = PSUM_W + POS_W;
  localparam int TARGET_SHIFT = 8;
  localparam int ERR_W = BLOCK_SUM_W - POS_W + 2;
  localparam int REL_W = 15;
  localparam int REL_FRAC = 14;
  localparam int REL_PRESHIFT = REL_FRAC - TARGET_SHIFT - 1;
  localparam int ERR_SCALED_W = ERR_W + REL_PRESHIFT;
  localparam logic signed [ERR_SCALED_W-1:0] REL_LIMIT = ERR_SCALED_W'(1) <<< (REL_FRAC - 1);
  localparam int STEP_PROD_W = GAIN_W + 1 + REL_W;
  localparam int STEP_BASE_SHIFT = REL_FRAC - GAIN_EXTRA;
  localparam int STEP_W = GAIN_FULL_W + 3;
  localparam int COMPARE_W = POWER_W + 2;
  localparam int MEAN_W = BLOCK_SUM_W - POS_W;

  // Input stage
  logic        [       POS_W-1:0] pos_r;
  logic                           in_valid_r;
  logic                           in_last_r;
  logic signed [        IN_W-1:0] in_re_r;
  logic signed [        IN_W-1:0] in_im_r;
  logic        [ GAIN_FULL_W-1:0] gain_r;
  logic        [ GAIN_FULL_W-1:0] gain_next_r;
  logic        [ GAIN_FULL_W-1:0] gain_prev_r;
  logic                           hold_next_r;
  logic signed [        GAIN_W:0] gain_mult;
  logic                           load;
  logic                           trigger;

  // Multiply and round
  logic                           mult_valid_r;
  logic                           mult_last_r;
  logic signed [      PROD_W-1:0] prod_re_r;
  logic signed [      PROD_W-1:0] prod_im_r;
  logic                           out_valid_r;
  logic                           out_last_r;
  logic                           out_sat_r;
  sample_t                        out_sample_r;
  logic signed [    SAMPLE_W-1:0] round_re;
  logic signed [    SAMPLE_W-1:0] round_im;
  logic                           sat_re;
  logic                           sat_im;

  // Power
  logic                           square_valid_r;
  logic                           square_last_r;
  logic        [    SQUARE_W-1:0] square_re_r;
  logic        [    SQUARE_W-1:0] square_im_r;
  logic                           psum_valid_r;
  logic                           psum_last_r;
  logic        [      PSUM_W-1:0] psum_r;
  logic        [ BLOCK_SUM_W-1:0] acc_r;
  logic        [ BLOCK_SUM_W-1:0] block_sum_r;
  logic                           block_done_r;
  logic                           block_ready_r;
  logic        [     POWER_W-1:0] power_r;
  logic        [     POWER_W-1:0] power_a;
  logic        [     POWER_W-1:0] power_b;
  logic        [     POWER_W-1:0] power_c;
  logic        [     POWER_W-2:0] power_majority;
  logic        [     POWER_W-1:0] power_nxt;

  // Gain update
  logic        [             3:0] target_log_r;
  logic        [             3:0] target_log;
  logic        [             3:0] update_valid_r;
  logic signed [       ERR_W-1:0] err_r;
  logic signed [ERR_SCALED_W-1:0] err_scaled;
  logic signed [       REL_W-1:0] rel_r;
  logic signed [ STEP_PROD_W-1:0] step_prod_r;
  logic signed [      STEP_W-1:0] step_shifted;
  logic signed [      STEP_W-1:0] step_r;
  logic signed [      STEP_W-1:0] gain_sum;
  logic        [   COMPARE_W-1:0] target_level;
  logic        [      MEAN_W-1:0] block_mean;
  logic                           far_high_r;
  logic                           far_low_r;
  logic                           in_band_r;
  logic        [   GAIN_FULL_W:0] gain_double;

  function automatic logic signed [SAMPLE_W:0] round_saturate(
      input logic signed [PROD_W-1:0] value);
    logic signed [PROD_W-1:0] rounded;
    rounded = (value + PROD_HALF) >>> GAIN_FRAC;
    if (rounded > PROD_W'(2 ** (SAMPLE_W - 1) - 1)) begin
      return {1'b1, SAMPLE_W'(2 ** (SAMPLE_W - 1) - 1)};
    end else if (rounded < -PROD_W'(2 ** (SAMPLE_W - 1))) begin
      return {1'b1, SAMPLE_W'(-(2 ** (SAMPLE_W - 1)))};
    end
    return {1'b0, rounded[SAMPLE_W-1:0]};
  endfunction

  // Load the gain at a block start and start an update mid-block
  // The update started at sample 8 of block j-1 uses the sum of block j-2 and
  // lands before block j starts, whatever the gaps between samples, so the
  // gain sequence depends only on the samples and not on the valid pattern.
  // While a burst is tracked the gain is loaded only when the average power
  // seen by that update lay outside the band around the target.
  assign load = i_valid && (pos_r == '0) && !i_freeze && !(i_tracking && hold_next_r);
  assign trigger = i_valid && (pos_r == POS_UPDATE) && !i_freeze && block_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r       <= '0;
      in_valid_r  <= 1'b0;
      gain_r      <= GAIN_UNITY;
      gain_prev_r <= GAIN_UNITY;
    end else begin
      in_valid_r <= i_valid;
      if (i_valid) begin
        pos_r <= pos_r + POS_W'(1);
      end
      if (i_valid && (pos_r == '0)) begin
        gain_prev_r <= gain_r;
      end
      if (load) begin
        gain_r <= gain_next_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    in_re_r   <= i_re;
    in_im_r   <= i_im;
    in_last_r <= (pos_r == POS_LAST);
  end

  // Multiply by the gain
  assign gain_mult = {1'b0, gain_r[GAIN_FULL_W-1-:GAIN_W]};

  always_ff @(posedge i_clk) begin
    prod_re_r   <= in_re_r * gain_mult;
    prod_im_r   <= in_im_r * gain_mult;
    mult_last_r <= in_last_r;
  end

  // Round and saturate
  assign {sat_re, round_re} = round_saturate(prod_re_r);
  assign {sat_im, round_im} = round_saturate(prod_im_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mult_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
      out_sat_r    <= 1'b0;
      out_sample_r <= '0;
    end else begin
      mult_valid_r <= in_valid_r;
      out_valid_r  <= mult_valid_r;
      out_sat_r    <= mult_valid_r && (sat_re || sat_im);
      if (mult_valid_r) begin
        out_sample_r.re <= round_re;
        out_sample_r.im <= round_im;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    out_last_r <= mult_last_r;
  end

  // Square each rail
  always_ff @(posedge i_clk) begin
    square_re_r   <= SQUARE_W'(out_sample_r.re * out_sample_r.re);
    square_im_r   <= SQUARE_W'(out_sample_r.im * out_sample_r.im);
    square_last_r <= out_last_r;
    psum_r        <= PSUM_W'(square_re_r) + PSUM_W'(square_im_r);
    psum_last_r   <= square_last_r;
  end

  // Sum the power over each block of 16 samples
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      square_valid_r <= 1'b0;
      psum_valid_r   <= 1'b0;
      acc_r          <= '0;
      block_sum_r    <= '0;
      block_done_r   <= 1'b0;
      block_ready_r  <= 1'b0;
    end else begin
      square_valid_r <= out_valid_r;
      psum_valid_r   <= square_valid_r;
      block_done_r   <= 1'b0;
      if (psum_valid_r) begin
        if (psum_last_r) begin
          block_sum_r   <= acc_r + BLOCK_SUM_W'(psum_r);
          acc_r         <= '0;
          block_done_r  <= 1'b1;
          block_ready_r <= 1'b1;
        end else begin
          acc_r <= acc_r + BLOCK_SUM_W'(psum_r);
        end
      end
    end
  end

  // Average the block power
  assign power_a = power_r;
  assign power_b = ~(power_r >> i_shift);
  assign power_c = {block_sum_r, {POWER_W - BLOCK_SUM_W{1'b0}}} >> i_shift;
  assign power_majority = (POWER_W-1)'((power_a & power_b) | (power_a & power_c) | (power_b & power_c));
  assign power_nxt = (power_a ^ power_b ^ power_c) + {power_majority, 1'b1};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_r <= '0;
    end else if (block_done_r) begin
      power_r <= power_nxt;
    end
  end

  // Locate the target's leading one
  always_comb begin
    target_log = '0;
    for (int bit_index = 1; bit_index < GAIN_W; bit_index++) begin
      if (i_target[bit_index]) target_log = 4'(bit_index);
    end
  end

  // Normalize the power error to the target
  assign err_scaled = (ERR_SCALED_W'(err_r) <<< REL_PRESHIFT) >>> target_log_r;

  // Scale the gain step
  assign step_shifted = STEP_W'(step_prod_r >>> (STEP_BASE_SHIFT + int'(i_shift)));
  assign gain_sum = signed'(STEP_W'(gain_r)) + step_r;

  // Compare the block mean and the average power with the target
  assign target_level = COMPARE_W'(i_target);
  assign block_mean = MEAN_W'(block_sum_r >> POS_W);

  always_ff @(posedge i_clk) begin
    far_high_r <= (COMPARE_W'(block_mean) > (target_level << 10)) &&
        (COMPARE_W'(power_r) > (target_level << 18));
    far_low_r <= (COMPARE_W'(block_mean) < (target_level << 6)) &&
        (COMPARE_W'(power_r) < (target_level << 14));
    in_band_r <= (COMPARE_W'(power_r) >= (target_level << 15)) &&
        (COMPARE_W'(power_r) <= (target_level << 17));
  end

  // Step by a factor of two from the gain of the measured block when far off
  // Halving or doubling the gain the block was measured with, not the current
  // one, keeps the next update, which still reads a block at that gain, from
  // stepping a second time.
  assign gain_double = {gain_prev_r, 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_log_r   <= '0;
      update_valid_r <= '0;
      gain_next_r    <= GAIN_UNITY;
      hold_next_r    <= 1'b0;
    end else begin
      target_log_r   <= target_log;
      update_valid_r <= {update_valid_r[2:0], trigger};
      if (update_valid_r[3]) begin
        hold_next_r <= in_band_r;
        if (far_high_r) begin
          gain_next_r <= (gain_prev_r >> 1) < GAIN_MIN ? GAIN_MIN : gain_prev_r >> 1;
        end else if (far_low_r) begin
          gain_next_r <= gain_double[GAIN_FULL_W] ? GAIN_MAX : gain_double[GAIN_FULL_W-1:0];
        end else if (gain_sum < signed'(STEP_W'(GAIN_MIN))) begin
          gain_next_r <= GAIN_MIN;
        end else if (gain_sum > signed'(STEP_W'(GAIN_MAX))) begin
          gain_next_r <= GAIN_MAX;
        end else begin
          gain_next_r <= gain_sum[GAIN_FULL_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    err_r <= signed'(ERR_W'({i_target, {TARGET_SHIFT{1'b0}}})) - signed'(ERR_W'(block_sum_r >> POS_W));
    if (err_scaled > REL_LIMIT) begin
      rel_r <= REL_W'(REL_LIMIT);
    end else if (err_scaled < -REL_LIMIT) begin
      rel_r <= -REL_W'(REL_LIMIT);
    end else begin
      rel_r <= err_scaled[REL_W-1:0];
    end
    step_prod_r <= gain_mult * rel_r;
    step_r <= step_shifted;
  end

  assign o_valid = out_valid_r;
  assign o_sample = out_sample_r;
  assign o_saturated = out_sat_r;
  assign o_gain = gain_r[GAIN_FULL_W-1-:GAIN_W];
  assign o_power = power_r;

`ifndef SYNTHESIS
  logic [1:0] in_block_r;
  logic [1:0] done_block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_block_r   <= '0;
      done_block_r <= '0;
    end else begin
      if (i_valid && pos_r == POS_LAST) in_block_r <= in_block_r + 2'd1;
      if (block_done_r) done_block_r <= done_block_r + 2'd1;
    end
  end

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_valid, o_sample, o_saturated, o_gain, o_power}
  ));
  a_gain_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gain_r >= GAIN_MIN && gain_next_r >= GAIN_MIN);
  // The update in block j-1 must see the sum of block j-2 and finish before block j
  a_update_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trigger |-> done_block_r == in_block_r && update_valid_r == '0);
  a_update_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> update_valid_r == '0);
  c_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_saturated);
  c_gain_min :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gain_next_r == GAIN_MIN);
  c_far_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) update_valid_r[3] && far_high_r);
  c_far_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) update_valid_r[3] && far_low_r);
  c_tracking_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && pos_r == '0 && !i_freeze && i_tracking && hold_next_r);
`endif

endmodule
