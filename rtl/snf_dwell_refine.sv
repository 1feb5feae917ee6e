// Carrier check after the hand-off

module snf_dwell_refine
  import snf_pkg::*;
#(
    parameter int GAP_W = 20
) (
    input logic i_clk,
    input logic i_rst_n,

    // Hand-off done with its cell energy and noise sum, N below 2P in a periodic search, FLL busy
    input logic                  i_arm,
    input logic [ACQ_CELL_W-1:0] i_energy,
    input logic [   NOISE_W-1:0] i_noise,
    input logic                  i_cancel,
    input logic                  i_short_window,
    input logic                  i_fll_running,

    // Preamble run presented, with its start index less the sample index three cycles before
    input logic                    i_load,
    input logic signed [GAP_W-1:0] i_lead,

    // First path run result after the hand-off, and whether it is the preamble run's
    input logic                i_done,
    input logic                i_preamble,
    input peak_t               i_cell,
    input peak_t               i_strongest,
    input logic  [NOISE_W-1:0] i_run_noise,

    // Sample index, carrier word in use and the configuration
    input logic                i_index_low,
    input logic [  FREQ_W-1:0] i_freq,
    input logic [  FREQ_W-1:0] i_centre,
    input logic [OFFSET_W-1:0] i_half_window,
    input logic [         4:0] i_segments,

    // New carrier word, one-cycle pulse, and whether the FLL pulls in again from it
    output logic              o_set_valid,
    output logic [FREQ_W-1:0] o_set_freq,
    output logic              o_set_restart
);

  localparam int FRACTION_BITS = 7;
  localparam int FRACTION_SHIFT = 21 - FRACTION_BITS;
  localparam int BIN_SHIFT = 21;
  localparam int SPAN_W = BIN_W + BIN_SHIFT;
  localparam logic [FREQ_W-1:0] HALF_BIN = FREQ_W'(1) << (BIN_SHIFT - 1);
  localparam int SCALED_W = 16;
  localparam int WEIGHT_W = 2 * SCALED_W;
  localparam int TOTAL_W = WEIGHT_W + 2;
  localparam int SHARE_BITS = 8;
  localparam int SHARE_W = SHARE_BITS + 1;
  localparam int ESTIMATE_W = 16;
  localparam int ESTIMATE_LOW = SPAN_W - ESTIMATE_W;
  localparam int PART_W = ESTIMATE_W + SHARE_W;
  localparam int DELTA_W = PART_W + 1;
  localparam int NEAR = 2;

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_WAIT,
    STEP_CORRECT,
    STEP_SCALE_CENTRE,
    STEP_SCALE_STRONGEST,
    STEP_SUM,
    STEP_OFFSET,
    STEP_PLACE,
    STEP_ISSUE
  } step_e;

  typedef enum logic [3:0] {
    WEIGH_IDLE,
    WEIGH_SCALE,
    WEIGH_SHIFT,
    WEIGH_CENTRE,
    WEIGH_HANDOFF,
    WEIGH_STRONGEST,
    WEIGH_GROWN,
    WEIGH_TOTAL,
    WEIGH_NORMALIZE,
    WEIGH_SHARE,
    WEIGH_DIVIDE,
    WEIGH_DONE
  } weigh_e;

  step_e                             step_r;
  weigh_e                            weigh_r;
  logic                              armed_r;
  logic        [     ACQ_CELL_W-1:0] handoff_energy_r;
  logic        [        NOISE_W-1:0] handoff_noise_r;
  logic        [     ACQ_CELL_W-1:0] cell_energy_r;
  logic        [     ACQ_CELL_W-1:0] strongest_energy_r;
  logic                              centre_use_r;
  logic                              strongest_use;
  logic                              strongest_use_r;
  logic        [        NOISE_W-1:0] run_noise_r;
  logic        [$clog2(NOISE_W)-1:0] noise_shift_r;
  logic        [       SCALED_W-1:0] handoff_scaled_r;
  logic        [       SCALED_W-1:0] run_scaled_r;
  logic        [     ACQ_CELL_W-1:0] factor_energy;
  logic        [       SCALED_W-1:0] factor_noise;
  logic        [       WEIGHT_W-1:0] product_r;
  logic        [       WEIGHT_W-1:0] weight_centre_r;
  logic        [       WEIGHT_W-1:0] weight_handoff_r;
  logic        [       WEIGHT_W-1:0] weight_strongest_r;
  logic        [        TOTAL_W-1:0] partial_r;
  logic        [        TOTAL_W-1:0] total_r;
  logic        [$clog2(TOTAL_W)-1:0] total_shift_r;
  logic        [       SCALED_W-1:0] divisor_r;
  logic        [         SCALED_W:0] rest_centre_r;
  logic        [         SCALED_W:0] rest_strongest_r;
  logic        [         SCALED_W:0] trial_centre;
  logic        [         SCALED_W:0] trial_strongest;
  logic        [        SHARE_W-1:0] share_centre_r;
  logic        [        SHARE_W-1:0] share_strongest_r;
  logic        [$clog2(SHARE_W)-1:0] divide_count_r;
  logic                              grown_r;
  logic        [         FREQ_W-1:0] freq_r;
  logic        [         SPAN_W-1:0] cell_freq_r;
  logic                              cell_seen_r;
  logic signed [          GAP_W-1:0] middle_r;
  logic signed [          GAP_W-1:0] count_r;
  logic                              counting_r;
  logic                              index_low_r;
  logic                              sample;
  logic        [                1:0] recent_r;
  logic        [                1:0] recent_count;
  logic        [         FREQ_W-1:0] base_r;
  logic        [          BIN_W-1:0] bin_centre_r;
  logic        [          BIN_W-1:0] bin_strongest_r;
  logic        [         SPAN_W-1:0] move_r;
  logic        [         SPAN_W-1:0] known_centre_r;
  logic        [         SPAN_W-1:0] known_strongest_r;
  logic        [         FREQ_W-1:0] from_base_r;
  // Bits below the resolution of the combination are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [         SPAN_W-1:0] estimate_centre_r;
  logic        [         SPAN_W-1:0] estimate_strongest_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [         PART_W-1:0] part_centre_r;
  logic signed [         PART_W-1:0] part_strongest_r;
  logic signed [        DELTA_W-1:0] delta_r;
  logic        [         FREQ_W-1:0] offset_r;
  logic        [         FREQ_W-1:0] word_r;
  logic                              far_r;
  logic                              start;
  logic        [                1:0] fraction_done;
  logic        [                1:0] fraction_held_r;
  logic        [    FRACTION_BITS:0] fraction             [2];
  logic        [         SPAN_W-1:0] fraction_word        [2];
  logic        [         OFFSET_W:0] distance;
  logic                              ready;

  // Note the carrier word at the middle sample of the centre cell
  // With the FLL on, the word moves while the run reads the cell, and the cell's bin measures the
  // carrier against the mean of those words. The FLL moves the word by a small part of its error
  // at each dump, so the word at the middle sample stands for that mean.
  assign sample = i_index_low != index_low_r;

  // Take off the samples that the lead has not yet counted
  assign recent_count = 2'(recent_r[0]) + 2'(recent_r[1]) + 2'(sample);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_low_r <= 1'b0;
      recent_r    <= '0;
    end else begin
      index_low_r <= i_index_low;
      recent_r    <= {recent_r[0], sample};
    end
    middle_r <= GAP_W'(i_half_window) - (GAP_W'(i_segments) << $clog2(
        ACQ_SEGMENT_CHIPS
    )) + GAP_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counting_r  <= 1'b0;
      cell_seen_r <= 1'b0;
    end else if (i_load) begin
      counting_r  <= 1'b1;
      cell_seen_r <= 1'b0;
      count_r     <= i_lead + middle_r - GAP_W'(recent_count);
    end else if (counting_r && sample) begin
      if (count_r == GAP_W'(1)) begin
        counting_r  <= 1'b0;
        cell_seen_r <= 1'b1;
        cell_freq_r <= i_freq[SPAN_W-1:0];
      end else begin
        count_r <= count_r - GAP_W'(1);
      end
    end
  end

  // Check every hand-off of a periodic search with N below 2P
  // A flat centre cell is left out of the average, so the check then needs the strongest cell.
  assign strongest_use = i_strongest.valid && !i_strongest.flat &&
      (distance > (OFFSET_W + 1)'(NEAR));

  assign start = (step_r == STEP_IDLE) && armed_r && !i_cancel && i_done && i_preamble &&
      cell_seen_r && i_cell.valid && (!i_cell.flat || strongest_use) && i_short_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
    end else if (i_arm) begin
      armed_r <= 1'b1;
    end else if (i_cancel || i_done) begin
      armed_r <= 1'b0;
    end
  end

  // Take the strongest cell only where it lies on another path than the centre cell
  assign distance = (i_strongest.location.offset >= i_cell.location.offset) ?
      {1'b0, i_strongest.location.offset} - {1'b0, i_cell.location.offset} :
      {1'b0, i_cell.location.offset} - {1'b0, i_strongest.location.offset};

  always_ff @(posedge i_clk) begin
    if (i_arm) begin
      handoff_energy_r <= i_energy;
      handoff_noise_r  <= i_noise;
    end
    if (start) begin
      freq_r             <= i_freq;
      cell_energy_r      <= i_cell.energy;
      strongest_energy_r <= i_strongest.energy;
      centre_use_r       <= !i_cell.flat;
      strongest_use_r    <= strongest_use;
      run_noise_r        <= i_run_noise;
    end
    base_r <= i_centre - HALF_BIN;
  end

  // Weigh each estimate by its cell energy against the noise sum of its own result
  // The preamble run requantizes more coarsely and has one dwell where the search round has K1, so
  // raw energies do not compare. Both noise sums are cut to 16 bits by one shift, and each cell is
  // weighed by its energy times the other result's noise sum.
  // Count the right shift that brings a value into SCALED_W bits
  function automatic logic [$clog2(TOTAL_W)-1:0] excess_bits(input logic [TOTAL_W-1:0] value);
    excess_bits = '0;
    for (int i = SCALED_W; i < TOTAL_W; i++)
    if (value[i]) excess_bits = ($clog2(TOTAL_W))'(i - (SCALED_W - 1));
  endfunction

  always_comb begin
    factor_energy = cell_energy_r;
    factor_noise  = handoff_scaled_r;
    case (weigh_r)
      WEIGH_HANDOFF: begin
        factor_energy = handoff_energy_r;
        factor_noise  = run_scaled_r;
      end
      WEIGH_STRONGEST: factor_energy = strongest_energy_r;
      default: begin
      end
    endcase
  end

  assign trial_centre = (divide_count_r == ($clog2(
      SHARE_W
  ))'(SHARE_BITS)) ? rest_centre_r : {rest_centre_r[SCALED_W-1:0], 1'b0};
  assign trial_strongest = (divide_count_r == ($clog2(
      SHARE_W
  ))'(SHARE_BITS)) ? rest_strongest_r : {rest_strongest_r[SCALED_W-1:0], 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cancel) begin
      weigh_r <= WEIGH_IDLE;
    end else if (start) begin
      weigh_r <= WEIGH_SCALE;
    end else begin
      case (weigh_r)
        WEIGH_IDLE:   weigh_r <= WEIGH_IDLE;
        WEIGH_DIVIDE: if (divide_count_r == '0) weigh_r <= WEIGH_DONE;
        WEIGH_DONE:   weigh_r <= WEIGH_DONE;
        default:      weigh_r <= weigh_e'(weigh_r + 4'd1);
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    product_r <= factor_energy * factor_noise;
    case (weigh_r)
      WEIGH_SCALE: begin
        noise_shift_r <= ($clog2(NOISE_W))'(excess_bits(TOTAL_W'(handoff_noise_r | run_noise_r)));
      end
      WEIGH_SHIFT: begin
        handoff_scaled_r <= SCALED_W'(handoff_noise_r >> noise_shift_r);
        run_scaled_r     <= SCALED_W'(run_noise_r >> noise_shift_r);
      end
      WEIGH_HANDOFF:   weight_centre_r <= centre_use_r ? product_r : '0;
      WEIGH_STRONGEST: weight_handoff_r <= product_r;
      WEIGH_GROWN: begin
        // A part-filled hand-off cell has the run's centre cell grow past twice its weight
        grown_r <= {1'b0, weight_centre_r} > {weight_handoff_r, 1'b0};
        weight_strongest_r <= strongest_use_r ? product_r : '0;
        partial_r <= TOTAL_W'(weight_centre_r) + TOTAL_W'(strongest_use_r ? product_r : '0);
      end
      WEIGH_TOTAL: begin
        // Count the hand-off's cell at a quarter of its weight
        // The search requantizes three bits more finely than the preamble run, and its clamp takes
        // most samples at the reset gain, which widens the spread of the hand-off's estimate.
        total_r <= partial_r + (grown_r ? '0 : TOTAL_W'(weight_handoff_r >> 2));
      end
      WEIGH_NORMALIZE: begin
        total_shift_r <= excess_bits(total_r);
      end
      WEIGH_SHARE: begin
        divisor_r         <= SCALED_W'(total_r >> total_shift_r);
        rest_centre_r     <= (SCALED_W + 1)'(TOTAL_W'(weight_centre_r) >> total_shift_r);
        rest_strongest_r  <= (SCALED_W + 1)'(TOTAL_W'(weight_strongest_r) >> total_shift_r);
        share_centre_r    <= '0;
        share_strongest_r <= '0;
        divide_count_r    <= ($clog2(SHARE_W))'(SHARE_BITS);
      end
      WEIGH_DIVIDE: begin
        // Keep the word in use when every weight is zero
        if (divisor_r == '0) begin
          share_centre_r <= '0;
          share_strongest_r <= '0;
        end else begin
          rest_centre_r <= (trial_centre >= {1'b0, divisor_r}) ?
              trial_centre - {1'b0, divisor_r} : trial_centre;
          rest_strongest_r <= (trial_strongest >= {1'b0, divisor_r}) ?
              trial_strongest - {1'b0, divisor_r} : trial_strongest;
          share_centre_r <= {share_centre_r[SHARE_W-2:0], trial_centre >= {1'b0, divisor_r}};
          share_strongest_r <= {
            share_strongest_r[SHARE_W-2:0], trial_strongest >= {1'b0, divisor_r}
          };
        end
        divide_count_r <= divide_count_r - 1'b1;
      end
      default: begin
      end
    endcase
  end

  // Place the carrier between the winning bin and its neighbours, for both cells
  snf_dwell_fraction u_fraction (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (start),
      .i_below   (i_cell.energy_below),
      .i_peak    (i_cell.energy),
      .i_above   (i_cell.energy_above),
      .o_done    (fraction_done[0]),
      .o_fraction(fraction[0])
  );

  snf_dwell_fraction u_fraction_strongest (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (start),
      .i_below   (i_strongest.energy_below),
      .i_peak    (i_strongest.energy),
      .i_above   (i_strongest.energy_above),
      .o_done    (fraction_done[1]),
      .o_fraction(fraction[1])
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      fraction_held_r <= '0;
    end else begin
      fraction_held_r <= fraction_held_r | fraction_done;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_fraction_word
    assign fraction_word[c] = {
      {(SPAN_W - FRACTION_BITS - 1 - FRACTION_SHIFT) {fraction[c][FRACTION_BITS]}},
      fraction[c],
      FRACTION_SHIFT'(0)
    };
  end

  assign ready = ((fraction_held_r | fraction_done) == 2'b11) && (weigh_r == WEIGH_DONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
    end else if (i_cancel) begin
      step_r <= STEP_IDLE;
    end else begin
      case (step_r)
        STEP_IDLE: begin
          if (start) step_r <= STEP_WAIT;
        end
        STEP_WAIT: begin
          if (ready) step_r <= STEP_CORRECT;
        end
        STEP_CORRECT: step_r <= STEP_SCALE_CENTRE;
        STEP_SCALE_CENTRE: step_r <= STEP_SCALE_STRONGEST;
        STEP_SCALE_STRONGEST: step_r <= STEP_SUM;
        STEP_SUM: step_r <= STEP_OFFSET;
        STEP_OFFSET: step_r <= STEP_PLACE;
        STEP_PLACE: step_r <= (!i_fll_running || (grown_r && far_r)) ? STEP_ISSUE : STEP_IDLE;
        STEP_ISSUE: step_r <= STEP_IDLE;
        default: step_r <= STEP_IDLE;
      endcase
    end
  end

  // Datapath, one add or multiply per step
  // Each cell gives the carrier against the word in use at the run's result, modulo 16 bins. The
  // hand-off's estimate is that word, so its weight only shrinks the move.
  always_ff @(posedge i_clk) begin
    case (step_r)
      STEP_IDLE: begin
        if (start) begin
          bin_centre_r    <= i_cell.location.bin;
          bin_strongest_r <= i_strongest.location.bin;
        end
      end
      STEP_WAIT: begin
        move_r <= cell_freq_r - freq_r[SPAN_W-1:0];
        known_centre_r <= move_r + {bin_centre_r, BIN_SHIFT'(0)};
        known_strongest_r <= move_r + {bin_strongest_r, BIN_SHIFT'(0)};
        from_base_r <= freq_r - base_r;
      end
      STEP_CORRECT: begin
        estimate_centre_r    <= known_centre_r + fraction_word[0];
        estimate_strongest_r <= known_strongest_r + fraction_word[1];
      end
      STEP_SCALE_CENTRE: begin
        part_centre_r <= PART_W
            '($signed({1'b0, share_centre_r}) * $signed(estimate_centre_r[SPAN_W-1:ESTIMATE_LOW]));
      end
      STEP_SCALE_STRONGEST: begin
        part_strongest_r <= PART_W'($signed({1'b0, share_strongest_r}) *
                                    $signed(estimate_strongest_r[SPAN_W-1:ESTIMATE_LOW]));
      end
      STEP_SUM: begin
        delta_r <= DELTA_W'(part_centre_r) + DELTA_W'(part_strongest_r);
      end
      STEP_OFFSET: begin
        offset_r <= from_base_r + FREQ_W'(delta_r <<< (ESTIMATE_LOW - SHARE_BITS));
        far_r <= (delta_r > $signed(
            DELTA_W'(HALF_BIN >> (ESTIMATE_LOW - SHARE_BITS))
        )) || (delta_r < -$signed(
            DELTA_W'(HALF_BIN >> (ESTIMATE_LOW - SHARE_BITS))
        ));
      end
      STEP_PLACE: begin
        // Keep the word in the range the hand-off gives, the search centre -8.5 to +7.5 bins
        // The run sees the carrier modulo 16 bins, and the search that found the burst covers
        // those 16 bins only, so a word more than 8 bins off is brought back into it.
        word_r <= base_r + {{(FREQ_W - SPAN_W) {offset_r[SPAN_W-1]}}, offset_r[SPAN_W-1:0]};
      end
      default: begin
      end
    endcase
  end

  // Set the word when the FLL is off or done, or beyond half a bin from a part-filled cell
  // A running FLL keeps a word from a whole hand-off cell, because a set stops its pull-in and a
  // restart late in the preamble would run its dumps into the unique word. After a part-filled
  // hand-off, which comes early, the FLL pulls in again from the new word.
  assign o_set_valid   = (step_r == STEP_ISSUE) && !i_cancel;
  assign o_set_freq    = word_r;
  assign o_set_restart = grown_r && far_r;

`ifndef SYNTHESIS
  // The weights are ready before the estimates are combined
  a_weights_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r == STEP_CORRECT |->
      weigh_r == WEIGH_DONE)
  else $error("snf_dwell_refine: weights not ready at the correction");

  // The shares of the two cells never exceed the whole
  a_shares_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r == STEP_CORRECT |->
      (share_centre_r + share_strongest_r) <= (SHARE_W + 1)'(1) << SHARE_BITS)
  else $error("snf_dwell_refine: shares %0d and %0d over one", share_centre_r, share_strongest_r);

  // The word is noted before its differences are formed
  a_wait_long :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r == STEP_WAIT && ready |-> $past(
      step_r
  ) == STEP_WAIT)
  else $error("snf_dwell_refine: estimates combined before the word differences were formed");

  // The middle sample of the centre cell is still ahead when the run is presented
  a_middle_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |->
      (i_lead + middle_r - GAP_W'(recent_count)) > 0)
  else $error("snf_dwell_refine: middle sample of the centre cell already passed");

  // The new word lies within -8.5 to +7.5 bins of the search centre, as a hand-off word does
  a_word_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_set_valid |-> ($signed(
      o_set_freq - base_r
  ) >= -$signed(
      FREQ_W'(1) << (SPAN_W - 1)
  )) && ($signed(
      o_set_freq - base_r
  ) < $signed(
      FREQ_W'(1) << (SPAN_W - 1)
  )))
  else $error("snf_dwell_refine: word %h outside the search range", o_set_freq);

`endif

endmodule
