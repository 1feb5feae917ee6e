// Carrier frequency-locked loop

module snf_carrier_fll
  import snf_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_start,
    input  logic                       i_stop,
    input  logic                       i_discard,
    // Phase lag of the first sum after the start, 4096 is a turn
    input  logic                       i_bias_valid,
    input  logic signed  [ANGLE_W-1:0] i_bias,
    // The dump's sym_aligned flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  prompt_dump_t               i_dump,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [        4:0] i_k1,
    input  logic         [        4:0] i_k2,
    input  logic         [        2:0] i_steps,
    input  logic         [   SF_W-1:0] i_dump_chips,
    input  logic         [       15:0] i_dumps,
    output logic signed  [ FREQ_W-1:0] o_step,
    output logic                       o_running
);

  localparam int STAGE_W = 3;
  localparam int PART_W = 2 * (2 ** STAGE_W - 1) + 1;
  localparam int UPDATES_W = 16;
  localparam int LOG_W = $clog2(SF_W + 1);
  localparam int BASE_W = 5;
  localparam int SHIFT_W = 6;
  localparam int COHERENT_LOG_MAX = 16;
  localparam int ACC_W = DUMP_W + 2;
  localparam int LEAD_W = $clog2(ACC_W);
  localparam int MANT_W = 16;
  localparam int MANT_TOP = MANT_W - 2;
  localparam int SHIFTED_W = ACC_W + MANT_TOP;
  localparam int PROD_W = 2 * MANT_W;
  localparam int PAIR_W = 32;
  localparam int VECTOR_TOP = PAIR_W - 2;
  localparam int CROSS_W = 32;
  localparam int ANGLE_SHIFT = 31 - ANGLE_W;
  localparam logic signed [CROSS_W-1:0] RATE_LIMIT = CROSS_W'(1) <<< 30;
  localparam int CORDIC_LATENCY = 14;
  localparam logic signed [ANGLE_W-1:0] TRANSITION_ANGLE = ANGLE_W'(768);

  typedef struct packed {
    logic              restart;
    logic              settled;
    logic              biased;
    logic [BASE_W-1:0] base;
  } update_tag_t;

  // Dump selection
  logic                             accept;
  logic                             skip;
  logic                             running_r;
  logic                             discard_r;
  logic        [              15:0] count_r;
  logic        [              15:0] count_nxt;
  logic                             flush;

  // Coherent length schedule
  logic        [       STAGE_W-1:0] stage_r;
  logic        [        PART_W-1:0] part_r;
  logic        [        PART_W-1:0] part_nxt;
  logic        [        PART_W-1:0] length;
  logic                             first;
  logic                             last;
  logic                             reference_r;
  logic                             reference_now;
  logic                             pair;
  logic                             fresh_r;
  logic signed [       ANGLE_W-1:0] bias_r;
  logic        [     UPDATES_W-1:0] updates_r;
  logic        [       UPDATES_W:0] updates_per_length;
  logic                             room;
  logic                             step_up;
  logic                             settled;
  logic        [          SF_W-1:0] chips_less_one;
  logic        [         LOG_W-1:0] chips_log;
  logic        [         LOG_W-1:0] chips_log_r;

  // Coherent sum
  logic                             valid0_r;
  logic                             first0_r;
  logic                             last0_r;
  logic                             pair0_r;
  update_tag_t                      tag0_r;
  logic signed [        DUMP_W-1:0] re0_r;
  logic signed [        DUMP_W-1:0] im0_r;
  logic signed [         ACC_W-1:0] acc_re_r;
  logic signed [         ACC_W-1:0] acc_im_r;
  logic                             complete_r;
  logic                             pair1_r;
  update_tag_t                      tag1_r;

  // Normalization
  logic        [         ACC_W-1:0] magnitude_bits;
  logic        [        LEAD_W-1:0] lead;
  logic                             norm_valid_r;
  logic                             pair2_r;
  update_tag_t                      tag2_r;
  logic signed [         ACC_W-1:0] norm_re_r;
  logic signed [         ACC_W-1:0] norm_im_r;
  logic        [        LEAD_W-1:0] lead_r;
  logic signed [     SHIFTED_W-1:0] re_shifted;
  logic signed [     SHIFTED_W-1:0] im_shifted;
  logic signed [        MANT_W-1:0] cur_re_r;
  logic signed [        MANT_W-1:0] cur_im_r;
  logic signed [        MANT_W-1:0] prev_re_r;
  logic signed [        MANT_W-1:0] prev_im_r;
  logic                             mult_valid_r;
  update_tag_t                      tag3_r;

  // Product with the previous sum
  logic signed [        PROD_W-1:0] prod_rr_r;
  logic signed [        PROD_W-1:0] prod_ii_r;
  logic signed [        PROD_W-1:0] prod_ir_r;
  logic signed [        PROD_W-1:0] prod_ri_r;
  logic                             prod_valid_r;
  update_tag_t                      tag4_r;
  // The top bit only repeats the sign and the low bits are below the angle's
  // resolution
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [        PAIR_W-1:0] dot_sum;
  logic signed [        PAIR_W-1:0] cross_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [      CORDIC_W-1:0] dot_r;
  logic signed [      CORDIC_W-1:0] cross_r;
  logic                             vector_valid_r;
  update_tag_t                      tag5_r;

  // Angle
  // The magnitude of the product is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      CORDIC_W-1:0] angle_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       ANGLE_W-1:0] angle;
  logic        [       ANGLE_W-1:0] angle_fixed;
  update_tag_t                      angle_tag;
  logic                             angle_valid;
  logic        [CORDIC_LATENCY-1:0] live_r;

  // Loop filter
  logic signed [       CROSS_W-1:0] error_word;
  logic                             symbol_flip;
  logic        [       SHIFT_W-1:0] shift_prop;
  logic        [       SHIFT_W-1:0] shift_integ;
  logic signed [       CROSS_W-1:0] prop_r;
  logic signed [       CROSS_W-1:0] integ_r;
  logic                             filter_valid_r;
  logic                             restart_r;
  logic signed [       CROSS_W-1:0] prop_late_r;
  logic                             rate_valid_r;
  logic                             restart_late_r;
  logic signed [       CROSS_W-1:0] rate_r;
  logic signed [       CROSS_W-1:0] rate_sum;
  logic                             rate_sat;
  logic signed [       CROSS_W-1:0] step_r;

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

  // Find the dump length exponent
  assign chips_less_one = i_dump_chips - SF_W'(1);

  always_comb begin
    chips_log = '0;
    for (int bit_index = 0; bit_index < SF_W; bit_index++) begin
      if (chips_less_one[bit_index]) chips_log = LOG_W'(bit_index + 1);
    end
  end

  always_ff @(posedge i_clk) begin
    chips_log_r <= chips_log;
  end

  // Place the dump in its coherent sum
  // A discarded dump opens a new sum and drops the reference, so the sum it
  // starts gives no update.
  assign length = PART_W'(1) << {stage_r, 1'b0};
  assign first = skip || (part_r == '0);
  assign part_nxt = first ? PART_W'(1) : part_r + PART_W'(1);
  assign last = (part_nxt == length);
  assign reference_now = reference_r && !skip;
  assign pair = last && reference_now;

  // Step up the length after 2^(K1+1) updates, while the next length fits
  assign updates_per_length = (UPDATES_W + 1)'(1) << ({1'b0, i_k1} + 6'd1);
  assign room = (6'(chips_log_r) + 6'({stage_r, 1'b0}) + 6'd2) <= 6'(COHERENT_LOG_MAX);
  assign step_up = pair && (stage_r < i_steps) && room &&
      ({1'b0, updates_r} + (UPDATES_W + 1)'(1) == updates_per_length);
  assign settled = (i_k1 != '0) && ((stage_r != '0) || ({1'b0, updates_r} >= updates_per_length));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      stage_r     <= '0;
      part_r      <= '0;
      reference_r <= 1'b0;
      updates_r   <= '0;
    end else if (accept) begin
      part_r <= last ? '0 : part_nxt;
      if (last) begin
        reference_r <= !step_up;
      end else begin
        reference_r <= reference_now;
      end
      if (step_up) begin
        stage_r   <= stage_r + STAGE_W'(1);
        updates_r <= '0;
      end else if (pair) begin
        updates_r <= updates_r + UPDATES_W'(1);
      end
    end
  end

  // Keep the bias for the update on the first sum after the start
  // A discard before that update drops the first sum, and the bias with it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      fresh_r <= 1'b1;
      bias_r  <= '0;
    end else begin
      if (accept && (skip || pair)) fresh_r <= 1'b0;
      if (i_bias_valid) bias_r <= i_bias;
    end
  end

  always_ff @(posedge i_clk) begin
    re0_r          <= i_dump.re;
    im0_r          <= i_dump.im;
    first0_r       <= first;
    last0_r        <= last;
    pair0_r        <= pair;
    tag0_r.restart <= step_up;
    tag0_r.settled <= settled;
    tag0_r.biased  <= pair && fresh_r;
    tag0_r.base    <= BASE_W'(chips_log_r) + BASE_W'({stage_r, 1'b0});
  end

  // Add the dump to the coherent sum
  always_ff @(posedge i_clk) begin
    if (valid0_r) begin
      acc_re_r <= first0_r ? ACC_W'(re0_r) : acc_re_r + ACC_W'(re0_r);
      acc_im_r <= first0_r ? ACC_W'(im0_r) : acc_im_r + ACC_W'(im0_r);
      pair1_r  <= pair0_r;
      tag1_r   <= tag0_r;
    end
  end

  // Find the leading one of both rails
  // Ones' complement stands in for the magnitude, which avoids an adder and
  // moves the leading one down by one bit only for exact negative powers of two.
  assign magnitude_bits = (acc_re_r ^ {ACC_W{acc_re_r[ACC_W-1]}}) |
      (acc_im_r ^ {ACC_W{acc_im_r[ACC_W-1]}});

  always_comb begin
    lead = '0;
    for (int bit_index = 1; bit_index < ACC_W; bit_index++) begin
      if (magnitude_bits[bit_index]) lead = LEAD_W'(bit_index);
    end
  end

  always_ff @(posedge i_clk) begin
    if (complete_r) begin
      norm_re_r <= acc_re_r;
      norm_im_r <= acc_im_r;
      lead_r    <= lead;
      pair2_r   <= pair1_r;
      tag2_r    <= tag1_r;
    end
  end

  // Normalize to a 16-bit mantissa
  assign re_shifted = (SHIFTED_W'(norm_re_r) <<< MANT_TOP) >>> lead_r;
  assign im_shifted = (SHIFTED_W'(norm_im_r) <<< MANT_TOP) >>> lead_r;

  always_ff @(posedge i_clk) begin
    if (norm_valid_r) begin
      cur_re_r  <= re_shifted[MANT_W-1:0];
      cur_im_r  <= im_shifted[MANT_W-1:0];
      prev_re_r <= cur_re_r;
      prev_im_r <= cur_im_r;
      tag3_r    <= tag2_r;
    end
  end

  // Multiply by the conjugate of the previous sum
  always_ff @(posedge i_clk) begin
    prod_rr_r <= cur_re_r * prev_re_r;
    prod_ii_r <= cur_im_r * prev_im_r;
    prod_ir_r <= cur_im_r * prev_re_r;
    prod_ri_r <= cur_re_r * prev_im_r;
    tag4_r    <= tag3_r;
  end

  assign dot_sum   = (prod_rr_r >>> 1) + (prod_ii_r >>> 1);
  assign cross_sum = (prod_ir_r >>> 1) - (prod_ri_r >>> 1);

  always_ff @(posedge i_clk) begin
    dot_r   <= dot_sum[VECTOR_TOP-:CORDIC_W];
    cross_r <= cross_sum[VECTOR_TOP-:CORDIC_W];
    tag5_r  <= tag4_r;
  end

  // Take the angle of the product
  snf_cordic #(
      .TAG_W($bits(update_tag_t))
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(vector_valid_r),
      .i_re   (dot_r),
      .i_im   (cross_r),
      .i_tag  (tag5_r),
      .o_valid(angle_valid),
      .o_mag  (angle_mag),
      .o_phase(angle),
      .o_tag  (angle_tag)
  );

  // Take the bias off the first update
  assign angle_fixed = angle_tag.biased ? angle - bias_r : angle;

  // Drop an angle of 3/8 turn or more once the loop has settled
  // Only a data transition in a dump turns a settled loop's sum that far, and it would
  // otherwise give a step of up to a whole alias range.
  assign symbol_flip = angle_tag.settled &&
      ((signed'(angle_fixed) >= TRANSITION_ANGLE) || (signed'(angle_fixed) <= -TRANSITION_ANGLE));

  // Turn the angle into a word error over the sum length
  assign error_word = CROSS_W'(signed'(angle_fixed)) <<< ANGLE_SHIFT;
  assign shift_prop = SHIFT_W'(i_k1) + SHIFT_W'(angle_tag.base);
  assign shift_integ = SHIFT_W'(i_k2) + SHIFT_W'(angle_tag.base);

  always_ff @(posedge i_clk) begin
    prop_r  <= error_word >>> shift_prop;
    integ_r <= error_word >>> shift_integ;
    if (i_k1 == '0 || symbol_flip) prop_r <= '0;
    if (i_k2 == '0 || symbol_flip) integ_r <= '0;
    restart_r      <= angle_tag.restart;
    prop_late_r    <= prop_r;
    restart_late_r <= restart_r;
  end

  // Integrate the rate
  assign rate_sum = rate_r + integ_r;
  assign rate_sat = (rate_sum > RATE_LIMIT) || (rate_sum < -RATE_LIMIT);

  // Clear the rate after the last update at the old length. The noise it has
  // gathered would count four times at the new length.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      rate_r <= '0;
    end else if (filter_valid_r) begin
      if (rate_sum > RATE_LIMIT) rate_r <= RATE_LIMIT;
      else if (rate_sum < -RATE_LIMIT) rate_r <= -RATE_LIMIT;
      else rate_r <= rate_sum;
    end else if (rate_valid_r && restart_late_r) begin
      rate_r <= '0;
    end
  end

  // Form the frequency step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      step_r <= '0;
    end else begin
      step_r <= rate_valid_r ? prop_late_r + rate_r : '0;
    end
  end

  // Carry the valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      valid0_r       <= 1'b0;
      complete_r     <= 1'b0;
      norm_valid_r   <= 1'b0;
      mult_valid_r   <= 1'b0;
      prod_valid_r   <= 1'b0;
      vector_valid_r <= 1'b0;
      live_r         <= '0;
      filter_valid_r <= 1'b0;
      rate_valid_r   <= 1'b0;
    end else begin
      valid0_r       <= accept;
      complete_r     <= valid0_r && last0_r;
      norm_valid_r   <= complete_r;
      mult_valid_r   <= norm_valid_r && pair2_r;
      prod_valid_r   <= mult_valid_r;
      vector_valid_r <= prod_valid_r;
      live_r         <= {live_r[CORDIC_LATENCY-2:0], vector_valid_r};
      filter_valid_r <= live_r[CORDIC_LATENCY-1];
      rate_valid_r   <= filter_valid_r;
    end
  end

  assign o_step    = step_r;
  assign o_running = running_r;

`ifndef SYNTHESIS
  logic pipeline_busy;

  assign pipeline_busy = valid0_r || complete_r || norm_valid_r || mult_valid_r || prod_valid_r ||
      vector_valid_r || (live_r != '0) || filter_valid_r || rate_valid_r;

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_step));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r |-> count_r < i_dumps);
  // Once stopped and drained, the loop leaves the word alone
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !running_r && !pipeline_busy |=> step_r == '0);
  a_mantissa :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    norm_valid_r |-> re_shifted == SHIFTED_W'(signed'(re_shifted[MANT_W-1:0]))
                  && im_shifted == SHIFTED_W'(signed'(im_shifted[MANT_W-1:0])));
  a_part_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_r < length);
  a_coherent_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r == '0 || 6'(chips_log_r) + 6'({stage_r, 1'b0}) <= 6'(COHERENT_LOG_MAX));
  a_bias_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bias_valid && !flush |-> fresh_r)
  else $error("snf_carrier_fll: bias after the first update was formed");
  a_angle_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[CORDIC_LATENCY-1] |-> angle_valid);
  c_rate_sat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) filter_valid_r && rate_sat);
  c_step_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && step_up);
  c_symbol_flip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) angle_valid && symbol_flip);
`endif

endmodule
