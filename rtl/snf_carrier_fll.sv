// Carrier frequency-locked loop

module snf_carrier_fll
  import snf_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_start,
    input  logic                      i_stop,
    input  logic                      i_discard,
    // The dump's sym_aligned flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  prompt_dump_t              i_dump,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [       4:0] i_k1,
    input  logic         [       4:0] i_k2,
    input  logic         [  SF_W-1:0] i_dump_chips,
    input  logic         [      15:0] i_dumps,
    output logic signed  [FREQ_W-1:0] o_step
);

  localparam int LEAD_W = $clog2(DUMP_W);
  localparam int MANT_W = 16;
  localparam int MANT_TOP = MANT_W - 2;
  localparam int SHIFTED_W = DUMP_W + MANT_TOP;
  localparam int PROD_W = 2 * MANT_W;
  localparam int CROSS_W = 32;
  localparam logic signed [CROSS_W-1:0] RATE_LIMIT = CROSS_W'(1) <<< 30;
  localparam int STAGES = 7;
  localparam int LOG_W = $clog2(SF_W + 1);
  localparam int SHIFT_W = 6;

  // Dump selection
  logic                        accept;
  logic                        skip;
  logic                        running_r;
  logic                        discard_r;
  logic        [         15:0] count_r;
  logic        [         15:0] count_nxt;
  logic        [   STAGES-1:0] valid_r;
  logic                        flush;

  // Normalization
  logic                        skip0_r;
  logic signed [   DUMP_W-1:0] re0_r;
  logic signed [   DUMP_W-1:0] im0_r;
  logic        [   DUMP_W-1:0] magnitude_bits;
  logic        [   LEAD_W-1:0] lead;
  logic                        skip1_r;
  logic signed [   DUMP_W-1:0] re1_r;
  logic signed [   DUMP_W-1:0] im1_r;
  logic        [   LEAD_W-1:0] lead1_r;
  logic signed [SHIFTED_W-1:0] re_shifted;
  logic signed [SHIFTED_W-1:0] im_shifted;
  logic signed [   MANT_W-1:0] cur_re_r;
  logic signed [   MANT_W-1:0] cur_im_r;
  logic signed [   MANT_W-1:0] prev_re_r;
  logic signed [   MANT_W-1:0] prev_im_r;
  logic                        have_cur_r;
  logic                        pair_ok_r;

  // Loop gains
  logic        [     SF_W-1:0] chips_less_one;
  logic        [    LOG_W-1:0] chips_log;
  logic        [    LOG_W-1:0] chips_log_r;
  logic        [  SHIFT_W-1:0] shift_prop_r;
  logic        [  SHIFT_W-1:0] shift_integ_r;

  // Discriminator and loop filter
  logic signed [   PROD_W-1:0] prod_a_r;
  logic signed [   PROD_W-1:0] prod_b_r;
  logic signed [  CROSS_W-1:0] cross_r;
  logic signed [  CROSS_W-1:0] prop_r;
  logic signed [  CROSS_W-1:0] integ_r;
  logic signed [  CROSS_W-1:0] prop6_r;
  logic signed [  CROSS_W-1:0] rate_r;
  logic signed [  CROSS_W-1:0] rate_sum;
  logic signed [  CROSS_W-1:0] step_r;
  logic                        rate_sat;

  // Accept dumps while running
  assign accept = running_r && i_dump.valid && !i_clear && !i_start;
  assign skip = discard_r || i_discard;
  assign count_nxt = count_r + 16'd1;
  assign flush = i_clear || i_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      discard_r <= 1'b0;
      count_r   <= '0;
    end else if (i_start) begin
      running_r <= (i_dumps != '0);
      discard_r <= 1'b0;
      count_r   <= '0;
    end else if (i_clear) begin
      running_r <= 1'b0;
      discard_r <= 1'b0;
      count_r   <= '0;
    end else begin
      discard_r <= skip && !accept;
      if (accept) begin
        count_r <= count_nxt;
      end
      if (i_stop || (accept && count_nxt == i_dumps)) begin
        running_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    re0_r   <= i_dump.re;
    im0_r   <= i_dump.im;
    skip0_r <= skip;
  end

  // Find the leading one of both rails
  // Ones' complement stands in for the magnitude, which avoids an adder and
  // moves the leading one down by one bit only for exact negative powers of two.
  assign magnitude_bits = (re0_r ^ {DUMP_W{re0_r[DUMP_W-1]}}) | (im0_r ^ {DUMP_W{im0_r[DUMP_W-1]}});

  always_comb begin
    lead = '0;
    for (int bit_index = 1; bit_index < DUMP_W; bit_index++) begin
      if (magnitude_bits[bit_index]) lead = LEAD_W'(bit_index);
    end
  end

  always_ff @(posedge i_clk) begin
    re1_r   <= re0_r;
    im1_r   <= im0_r;
    lead1_r <= lead;
    skip1_r <= skip0_r;
  end

  // Normalize to a 16-bit mantissa
  assign re_shifted = (SHIFTED_W'(re1_r) <<< MANT_TOP) >>> lead1_r;
  assign im_shifted = (SHIFTED_W'(im1_r) <<< MANT_TOP) >>> lead1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      have_cur_r <= 1'b0;
      pair_ok_r  <= 1'b0;
    end else if (valid_r[1]) begin
      have_cur_r <= 1'b1;
      pair_ok_r  <= have_cur_r && !skip1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      cur_re_r  <= re_shifted[MANT_W-1:0];
      cur_im_r  <= im_shifted[MANT_W-1:0];
      prev_re_r <= cur_re_r;
      prev_im_r <= cur_im_r;
    end
  end

  // Form the cross product of successive dumps
  always_ff @(posedge i_clk) begin
    prod_a_r <= cur_im_r * prev_re_r;
    prod_b_r <= cur_re_r * prev_im_r;
    cross_r  <= (prod_a_r >>> 1) - (prod_b_r >>> 1);
  end

  // Scale the gains by the dump length
  assign chips_less_one = i_dump_chips - SF_W'(1);

  always_comb begin
    chips_log = '0;
    for (int bit_index = 0; bit_index < SF_W; bit_index++) begin
      if (chips_less_one[bit_index]) chips_log = LOG_W'(bit_index + 1);
    end
  end

  always_ff @(posedge i_clk) begin
    chips_log_r   <= chips_log;
    shift_prop_r  <= SHIFT_W'(i_k1) + SHIFT_W'(chips_log_r);
    shift_integ_r <= SHIFT_W'(i_k2) + SHIFT_W'(chips_log_r);
  end

  // Scale the proportional and integral paths
  always_ff @(posedge i_clk) begin
    prop_r  <= cross_r >>> shift_prop_r;
    integ_r <= cross_r >>> shift_integ_r;
    if (i_k1 == '0) prop_r <= '0;
    if (i_k2 == '0) integ_r <= '0;
    prop6_r <= prop_r;
  end

  // Integrate the rate
  assign rate_sum = rate_r + integ_r;
  assign rate_sat = (rate_sum > RATE_LIMIT) || (rate_sum < -RATE_LIMIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      rate_r <= '0;
    end else if (valid_r[5]) begin
      if (rate_sum > RATE_LIMIT) rate_r <= RATE_LIMIT;
      else if (rate_sum < -RATE_LIMIT) rate_r <= -RATE_LIMIT;
      else rate_r <= rate_sum;
    end
  end

  // Form the frequency step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      step_r <= '0;
    end else begin
      step_r <= valid_r[6] ? prop6_r + rate_r : '0;
    end
  end

  // Carry the valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], accept};
      if (!pair_ok_r) valid_r[3] <= 1'b0;
    end
  end

  assign o_step = step_r;

`ifndef SYNTHESIS
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_step));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r |-> count_r < i_dumps);
  // Once stopped and drained, the loop leaves the word alone
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !running_r && valid_r == '0 |=> step_r == '0);
  a_mantissa :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[1] |-> re_shifted == SHIFTED_W'(signed'(re_shifted[MANT_W-1:0]))
                && im_shifted == SHIFTED_W'(signed'(im_shifted[MANT_W-1:0])));
  c_rate_sat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[5] && rate_sat);
`endif

endmodule
