// Hand-off arithmetic

module snf_dwell_handoff
  import snf_pkg::*;
#(
    localparam int SLACK_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Candidate and its run, held from i_start to o_done
    input logic                    i_start,
    input logic [CODE_PHASE_W-1:0] i_ref_phase,
    input logic [     INDEX_W-1:0] i_dwell_start,
    input logic [    OFFSET_W-1:0] i_offset,
    input logic [       BIN_W-1:0] i_bin,
    input logic [  ACQ_CELL_W-1:0] i_energy_below,
    input logic [  ACQ_CELL_W-1:0] i_energy,
    input logic [  ACQ_CELL_W-1:0] i_energy_above,
    input logic                    i_paced,
    input logic [     SLACK_W-1:0] i_lead,
    input logic [     SLACK_W-1:0] i_arm,
    input logic [     INDEX_W-1:0] i_index,

    // Configuration
    input logic [             4:0] i_segments,
    input logic [CODE_PHASE_W-1:0] i_period,
    input logic [      FREQ_W-1:0] i_centre,
    input logic                    i_stored,
    input logic [             4:0] i_degree,
    input logic [        SF_W-1:0] i_dump_chips,

    // Results, valid from o_done until the next i_start, o_ready while none is running
    output logic                           o_busy,
    output logic                           o_ready,
    output logic                           o_done,
    output logic                           o_ok,
    output logic                           o_decided,
    output logic        [CODE_PHASE_W-1:0] o_phase,
    output logic        [     INDEX_W-1:0] o_start_index,
    output logic        [      FREQ_W-1:0] o_freq,
    output logic                           o_freq_final,
    output logic signed [BIN_OFFSET_W-1:0] o_freq_offset,

    // Slack left to the start index, counted in samples since i_start
    output logic             o_slack_ok,
    output logic [SLACK_W:0] o_slack_left
);

  localparam int HALF_W = INDEX_W / 2;
  localparam int WIDE_W = CODE_PHASE_W + 2;
  localparam int REDUCE_STEPS = WIDE_W;
  localparam int SHIFT_W = WIDE_W + REDUCE_STEPS - 1;
  localparam int K_W = CODE_PHASE_W;
  localparam int ALIGN_W = $clog2(WIDE_W);
  localparam int CYCLES_W = 8;
  // The interpolator strobes a chip at least 16 cycles after its sample, so the finger can be
  // started before its generator has finished the jump. Six cycles of that are kept in hand.
  localparam int STROBE_CREDIT = 12;
  localparam int ARM_MIN_CYCLES = 4;
  // Lead beyond the arm, in cycles: the wait for the detection verdict (13), the generator slot
  // and the accept (3), the registered slack check (3) and room for five reduction steps
  localparam int LEAD_SPAN = 24;
  // The carrier word goes out 14 cycles after the start, once the fraction is in, and its first
  // sample leaves the frontend 20 cycles later. The finger starts on the first output that holds
  // that sample. Its chips centred on older samples are corrected by the FLL bias, which covers
  // the first dump only, so the start moves back by the filter delay less two dumps when the
  // dumps are short, two samples being kept for the rate estimate.
  localparam int CARRIER_CYCLES = 34;
  localparam int CENTRE_SAMPLES = 18;
  // The accept needs B + 3 samples of registered slack
  localparam int SLACK_MARGIN = 4;
  localparam int RATE_WINDOW = 64;
  localparam int RATE_SHIFT = $clog2(RATE_WINDOW);
  localparam int FRACTION_BITS = 7;
  localparam int FRACTION_SHIFT = 21 - FRACTION_BITS;

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_ADD_LOW,
    STEP_ADD_HIGH,
    STEP_SUB_LOW,
    STEP_SUB_HIGH,
    STEP_CHOOSE,
    STEP_TARGET_LOW,
    STEP_TARGET_HIGH,
    STEP_REDUCE,
    STEP_DONE
  } step_e;

  step_e                            step_r;
  logic  [             INDEX_W-1:0] index_r;
  logic  [             INDEX_W-1:0] centre;
  logic  [             INDEX_W-1:0] ahead;
  logic  [             SLACK_W-1:0] elapsed_r;
  logic                             index_bit_r;
  logic  [               SLACK_W:0] slack_left_r;
  logic  [               SLACK_W:0] arm_need_r;
  logic  [             SLACK_W-1:0] lead_r;
  logic  [             SLACK_W-1:0] arm_r;
  logic  [          RATE_SHIFT-1:0] window_r;
  logic  [            RATE_SHIFT:0] count_r;
  logic  [            RATE_SHIFT:0] rate_r;
  logic  [            RATE_SHIFT:0] rate_prev_r;
  logic  [            RATE_SHIFT:0] pace;
  logic  [             SLACK_W-1:0] paced_lead_r;
  logic  [             SLACK_W-1:0] paced_arm_r;
  logic                             sample_seen;
  logic  [                HALF_W:0] gap_low_r;
  logic  [              HALF_W-1:0] gap_high_r;
  logic  [                 K_W-1:0] k_r;
  logic  [              WIDE_W-1:0] wide_r;
  logic  [             SHIFT_W-1:0] period_shift_r;
  logic  [$clog2(REDUCE_STEPS)-1:0] reduce_count_r;
  logic  [             ALIGN_W-1:0] period_lead_r;
  logic  [             ALIGN_W-1:0] wide_lead;
  logic  [             ALIGN_W-1:0] reduce_start;
  logic  [        JUMP_COUNT_W-1:0] jump_cycles_r;
  logic  [            CYCLES_W-1:0] arm_cycles_r;
  logic  [            CYCLES_W-1:0] lead_cycles_r;
  logic  [             INDEX_W-1:0] target;
  logic  [              FREQ_W-1:0] freq_r;
  logic  [        BIN_OFFSET_W-1:0] freq_offset_r;
  logic                             decided_r;
  logic  [             SLACK_W-1:0] centre_extra_r;
  logic  [             SLACK_W-1:0] slack_floor_r;
  logic  [             SLACK_W-1:0] late_lead_r;
  logic  [             SLACK_W-1:0] slack_r;
  logic                             ok_r;
  logic                             done_r;
  logic  [                    10:0] span_minus_one;
  logic  [              FREQ_W-1:0] bin_word;
  logic                             gap_negative;
  logic                             gap_zero;
  logic                             gap_small;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [                HALF_W:0] gap_plus_one;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [                HALF_W:0] slack_far;
  logic                             reduce_fits;
  logic  [              WIDE_W-1:0] reduce_sub;
  logic                             fraction_done;
  logic  [         FRACTION_BITS:0] fraction;
  logic                             fraction_pending_r;
  logic  [             SLACK_W-1:0] carrier_lead_r;
  logic  [             SLACK_W-1:0] paced_jump_lead_r;
  logic  [              FREQ_W-1:0] fraction_word;

  // Form M - 1 and the Doppler bin word
  assign span_minus_one = {i_segments, 6'd0} - 11'd1;
  assign bin_word = {{(FREQ_W - BIN_W - 21) {i_bin[BIN_W-1]}}, i_bin, 21'd0};

  // Place the carrier between the winning bin and its neighbours
  snf_dwell_fraction u_fraction (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (i_start),
      .i_below   (i_energy_below),
      .i_peak    (i_energy),
      .i_above   (i_energy_above),
      .o_done    (fraction_done),
      .o_fraction(fraction)
  );

  assign fraction_word = {
    {(FREQ_W - FRACTION_BITS - 1 - FRACTION_SHIFT) {fraction[FRACTION_BITS]}},
    fraction,
    FRACTION_SHIFT'(0)
  };

  // Classify the gap d = index + lead - s_c
  assign gap_negative = gap_high_r[HALF_W-1];
  assign gap_zero = (gap_high_r == '0) && (gap_low_r[HALF_W-1:0] == '0);
  assign gap_small = (gap_high_r == '0) && (gap_low_r[HALF_W-1:0] != '1);
  assign gap_plus_one = {1'b0, gap_low_r[HALF_W-1:0]} + (HALF_W + 1)'(1);
  assign slack_far = {1'b0, ~gap_low_r[HALF_W-1:0]} + (HALF_W + 1)'(lead_r) + (HALF_W + 1)'(1);

  // Chip centre s_c, index plus lead, and start index s_c + 2k, each in two halves
  snf_dwell_add u_centre_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_low  (step_r == STEP_ADD_LOW),
      .i_high (step_r == STEP_ADD_HIGH),
      .i_a    (i_dwell_start),
      .i_b    (INDEX_W'(i_offset)),
      .o_sum  (centre)
  );

  snf_dwell_add u_ahead_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_low  (step_r == STEP_ADD_LOW),
      .i_high (step_r == STEP_ADD_HIGH),
      .i_a    (index_r),
      .i_b    (INDEX_W'(lead_r)),
      .o_sum  (ahead)
  );

  snf_dwell_add u_target_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_low  (step_r == STEP_TARGET_LOW),
      .i_high (step_r == STEP_TARGET_HIGH),
      .i_a    (centre),
      .i_b    (INDEX_W'({k_r, 1'b0})),
      .o_sum  (target)
  );

  // Start the reduction at the shift that puts the period's top bit on the sum's
  always_comb begin
    wide_lead = '0;
    for (int b = 1; b < WIDE_W; b++) begin
      if (wide_r[b]) wide_lead = ALIGN_W'(b);
    end
    reduce_start = (wide_lead > period_lead_r) ? wide_lead - period_lead_r : '0;
  end

  always_ff @(posedge i_clk) begin
    period_lead_r <= '0;
    for (int b = 1; b < CODE_PHASE_W; b++) begin
      if (i_period[b]) period_lead_r <= ALIGN_W'(b);
    end
  end

  // Reduce modulo P one shifted period per step
  assign reduce_fits = (period_shift_r[SHIFT_W-1:WIDE_W] == '0) &&
      (wide_r >= period_shift_r[WIDE_W-1:0]);
  assign reduce_sub = wide_r - period_shift_r[WIDE_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
      done_r <= 1'b0;
      ok_r   <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (step_r)
        STEP_IDLE: begin
          if (i_start) step_r <= STEP_ADD_LOW;
        end
        STEP_ADD_LOW:    step_r <= STEP_ADD_HIGH;
        STEP_ADD_HIGH:   step_r <= STEP_SUB_LOW;
        STEP_SUB_LOW:    step_r <= STEP_SUB_HIGH;
        STEP_SUB_HIGH:   step_r <= STEP_CHOOSE;
        STEP_CHOOSE: begin
          ok_r   <= gap_negative || gap_small;
          step_r <= STEP_TARGET_LOW;
        end
        STEP_TARGET_LOW: step_r <= STEP_TARGET_HIGH;
        STEP_TARGET_HIGH: step_r <= STEP_REDUCE;
        STEP_REDUCE: begin
          if (reduce_count_r == '0) step_r <= STEP_DONE;
        end
        STEP_DONE: begin
          done_r <= 1'b1;
          step_r <= STEP_IDLE;
        end
        default: step_r <= STEP_IDLE;
      endcase
    end
  end

  // Datapath, one add per step
  always_ff @(posedge i_clk) begin
    case (step_r)
      STEP_IDLE: begin
        index_r <= i_index;
        lead_r  <= i_paced ? paced_lead_r : i_lead;
        arm_r   <= i_paced ? paced_arm_r : i_arm;
      end
      STEP_ADD_LOW: begin
        wide_r        <= WIDE_W'(i_ref_phase) + WIDE_W'(span_minus_one);
        freq_r        <= i_centre + bin_word;
        freq_offset_r <= BIN_OFFSET_W'(signed'({i_bin, 7'd0}));
      end
      STEP_SUB_LOW: begin
        gap_low_r <= {1'b0, ahead[HALF_W-1:0]} - {1'b0, centre[HALF_W-1:0]};
      end
      STEP_SUB_HIGH: begin
        gap_high_r <= ahead[INDEX_W-1:HALF_W] - centre[INDEX_W-1:HALF_W] -
            HALF_W'(gap_low_r[HALF_W]);
      end
      STEP_CHOOSE: begin
        // k = ceil(d / 2) when d > 0, else 0 and the slack is lead - d
        if (gap_zero) begin
          k_r     <= '0;
          slack_r <= lead_r;
        end else if (gap_negative) begin
          k_r <= '0;
          if (gap_high_r != '1 || slack_far[HALF_W:SLACK_W] != '0) begin
            slack_r <= '1;
          end else begin
            slack_r <= slack_far[SLACK_W-1:0];
          end
        end else begin
          k_r     <= gap_plus_one[K_W:1];
          slack_r <= lead_r + SLACK_W'(gap_low_r[0]);
        end
      end
      STEP_TARGET_LOW: begin
        wide_r <= wide_r + WIDE_W'(k_r);
      end
      STEP_TARGET_HIGH: begin
        period_shift_r <= SHIFT_W'(i_period) << reduce_start;
        reduce_count_r <= ($clog2(REDUCE_STEPS))'(reduce_start);
      end
      STEP_REDUCE: begin
        if (reduce_fits) wide_r <= reduce_sub;
        period_shift_r <= period_shift_r >> 1;
        reduce_count_r <= reduce_count_r - 1'b1;
      end
      default: begin
      end
    endcase

    // Add the fraction to the bin word once it is known
    if (fraction_done) begin
      freq_r        <= freq_r + fraction_word;
      freq_offset_r <= freq_offset_r + BIN_OFFSET_W'(signed'(fraction));
    end
  end

  // Note when the candidate has been kept or dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) decided_r <= 1'b0;
    else if (step_r == STEP_CHOOSE) decided_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fraction_pending_r <= 1'b0;
    else if (i_start) fraction_pending_r <= 1'b1;
    else if (fraction_done) fraction_pending_r <= 1'b0;
  end

  assign o_busy        = (step_r != STEP_IDLE) || fraction_pending_r;
  assign o_ready       = step_r == STEP_IDLE;
  assign o_done        = done_r;
  assign o_ok          = ok_r;
  assign o_decided     = decided_r;
  assign o_phase       = wide_r[CODE_PHASE_W-1:0];
  assign o_start_index = target;
  assign o_freq        = freq_r;
  assign o_freq_final  = !fraction_pending_r;
  assign o_freq_offset = signed'(freq_offset_r);

  // Count samples since the arithmetic read the index
  assign sample_seen   = i_index[0] != index_bit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elapsed_r   <= '0;
      index_bit_r <= 1'b0;
    end else begin
      index_bit_r <= i_index[0];
      if (i_start) begin
        elapsed_r <= '0;
      end else if (sample_seen && elapsed_r != '1) begin
        elapsed_r <= elapsed_r + 1'b1;
      end
    end
  end

  // Count the samples of every 64-cycle window
  // The lead and the arming need are cycle budgets, so they scale with the faster of the last
  // two windows plus one sample. This assumes a steady sample strobe.
  assign pace = (rate_r > rate_prev_r) ? rate_r : rate_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r    <= '0;
      count_r     <= '0;
      rate_r      <= (RATE_SHIFT + 1)'(RATE_WINDOW);
      rate_prev_r <= (RATE_SHIFT + 1)'(RATE_WINDOW);
    end else begin
      window_r <= window_r + 1'b1;
      if (window_r == '1) begin
        rate_prev_r <= rate_r;
        rate_r      <= (count_r == (RATE_SHIFT + 1)'(RATE_WINDOW)) ? count_r : count_r + 1'b1;
        count_r     <= (RATE_SHIFT + 1)'(sample_seen);
      end else begin
        count_r <= count_r + (RATE_SHIFT + 1)'(sample_seen);
      end
    end
  end

  // Size the arm and the lead on the jump of the active configuration
  always_ff @(posedge i_clk) begin
    jump_cycles_r <= jump_cycles(i_stored, i_degree, i_period);
    if (jump_cycles_r > JUMP_COUNT_W'(STROBE_CREDIT + ARM_MIN_CYCLES)) begin
      arm_cycles_r <= CYCLES_W'(jump_cycles_r) - CYCLES_W'(STROBE_CREDIT);
    end else begin
      arm_cycles_r <= CYCLES_W'(ARM_MIN_CYCLES);
    end
    lead_cycles_r <= arm_cycles_r + CYCLES_W'(LEAD_SPAN);
  end

  always_ff @(posedge i_clk) begin
    paced_jump_lead_r <= (SLACK_W'(lead_cycles_r) * SLACK_W'(pace)) >> RATE_SHIFT;
    if ((SF_W + 1)'({i_dump_chips, 1'b0}) < (SF_W + 1)'(CENTRE_SAMPLES)) begin
      centre_extra_r <= SLACK_W'(CENTRE_SAMPLES) - SLACK_W'({i_dump_chips, 1'b0});
    end else begin
      centre_extra_r <= '0;
    end
    carrier_lead_r <= ((SLACK_W'(CARRIER_CYCLES) * SLACK_W'(pace)) >> RATE_SHIFT) + centre_extra_r;
    // Keep the lead above the slack that the check at the accept needs, which the cycle budgets
    // no longer give at a low sample rate
    slack_floor_r <= paced_arm_r + SLACK_W'(SLACK_MARGIN);
    late_lead_r <= (carrier_lead_r > slack_floor_r) ? carrier_lead_r : slack_floor_r;
    paced_lead_r <= (paced_jump_lead_r > late_lead_r) ? paced_jump_lead_r : late_lead_r;
    paced_arm_r  <= (SLACK_W'(arm_cycles_r) * SLACK_W'(pace) + SLACK_W'(RATE_WINDOW - 1)) >> RATE_SHIFT;
  end

  // Check the slack when a jump or slew is accepted
  // The slack is registered, so one more sample than the limit is kept in hand
  always_ff @(posedge i_clk) begin
    slack_left_r <= {1'b0, slack_r} - {1'b0, elapsed_r};
    arm_need_r   <= (SLACK_W + 1)'(arm_r) + (SLACK_W + 1)'(3);
  end

  assign o_slack_ok   = !slack_left_r[SLACK_W] && (slack_left_r >= arm_need_r);
  assign o_slack_left = slack_left_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == STEP_IDLE)
  else $error("snf_dwell_handoff: start while busy");

  a_phase_reduced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && i_period != '0 |-> wide_r < WIDE_W'(i_period))
  else $error("snf_dwell_handoff: phase %0d not below the code period %0d", wide_r, i_period);
`endif

endmodule
