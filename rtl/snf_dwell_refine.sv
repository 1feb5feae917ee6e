// Carrier check after the hand-off

module snf_dwell_refine
  import snf_pkg::*;
#(
    parameter int GAP_W = 20
) (
    input logic i_clk,
    input logic i_rst_n,

    // Hand-off done with its cell energy and noise sum, N below 2P in a periodic search, FLL on
    input logic                  i_arm,
    input logic [ACQ_CELL_W-1:0] i_energy,
    input logic [   NOISE_W-1:0] i_noise,
    input logic                  i_cancel,
    input logic                  i_short_window,
    input logic                  i_fll_on,

    // Preamble run presented, with its start index less the sample index three cycles before
    input logic                    i_load,
    input logic signed [GAP_W-1:0] i_lead,

    // First path run result after the hand-off, and whether it is the preamble run's
    input logic                i_done,
    input logic                i_preamble,
    input peak_t               i_cell,
    input logic  [NOISE_W-1:0] i_run_noise,

    // Sample index, carrier word in use and the configuration
    input logic                i_index_low,
    input logic [  FREQ_W-1:0] i_freq,
    input logic [  FREQ_W-1:0] i_centre,
    input logic [OFFSET_W-1:0] i_half_window,
    input logic [         4:0] i_segments,

    // New carrier word, one-cycle pulse
    output logic              o_set_valid,
    output logic [FREQ_W-1:0] o_set_freq
);

  localparam int FRACTION_BITS = 7;
  localparam int FRACTION_SHIFT = 21 - FRACTION_BITS;
  localparam int BIN_SHIFT = 21;
  localparam int SPAN_W = BIN_W + BIN_SHIFT;
  localparam logic [FREQ_W-1:0] HALF_BIN = FREQ_W'(1) << (BIN_SHIFT - 1);
  localparam int HALF_NOISE_W = NOISE_W / 2;
  localparam int PRODUCT_W = 2 * ACQ_CELL_W;
  localparam int SPLIT_W = 24;

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_FRACTION,
    STEP_CORRECT,
    STEP_MOVE,
    STEP_WRAP,
    STEP_PLACE,
    STEP_DIFFER,
    STEP_JUDGE,
    STEP_ISSUE
  } step_e;

  typedef enum logic [2:0] {
    GROW_IDLE,
    GROW_RUN_LOW,
    GROW_RUN_HIGH,
    GROW_HANDOFF_LOW,
    GROW_HANDOFF_HIGH,
    GROW_SUM,
    GROW_LOW,
    GROW_HIGH
  } grow_e;

  step_e                                step_r;
  logic                                 armed_r;
  logic        [        ACQ_CELL_W-1:0] handoff_energy_r;
  logic        [           NOISE_W-1:0] handoff_noise_r;
  logic        [        ACQ_CELL_W-1:0] cell_energy_r;
  logic        [           NOISE_W-1:0] run_noise_r;
  grow_e                                grow_r;
  logic        [        ACQ_CELL_W-1:0] factor_energy;
  logic        [        ACQ_CELL_W-1:0] factor_noise;
  logic        [         PRODUCT_W-1:0] product_r;
  logic        [        ACQ_CELL_W-1:0] cell_low_r;
  logic        [        ACQ_CELL_W-1:0] cell_carry_r;
  logic        [         PRODUCT_W-1:0] cell_high_r;
  logic        [        ACQ_CELL_W-1:0] handoff_low_r;
  logic        [         PRODUCT_W-1:0] handoff_high_r;
  logic        [NOISE_W+ACQ_CELL_W-1:0] cell_product;
  logic        [  NOISE_W+ACQ_CELL_W:0] handoff_double;
  logic                                 low_above_r;
  logic                                 grown_r;
  logic        [            FREQ_W-1:0] freq_r;
  logic        [            FREQ_W-1:0] cell_freq_r;
  logic                                 cell_seen_r;
  logic signed [             GAP_W-1:0] middle_r;
  logic signed [             GAP_W-1:0] count_r;
  logic                                 counting_r;
  logic                                 index_low_r;
  logic                                 sample;
  logic        [                   1:0] recent_r;
  logic        [                   1:0] recent_count;
  logic        [            FREQ_W-1:0] difference_r;
  logic        [            FREQ_W-1:0] base_r;
  logic        [             BIN_W-1:0] bin_r;
  logic        [            FREQ_W-1:0] bin_word;
  logic        [            FREQ_W-1:0] fraction_word;
  logic        [            FREQ_W-1:0] correction_r;
  logic        [            FREQ_W-1:0] word_r;
  logic        [            FREQ_W-1:0] offset_r;
  logic                                 far;
  logic                                 start;
  logic                                 fraction_done;
  logic        [       FRACTION_BITS:0] fraction;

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
        cell_freq_r <= i_freq;
      end else begin
        count_r <= count_r - GAP_W'(1);
      end
    end
  end

  // Check every hand-off of a periodic search with N below 2P
  assign start = (step_r == STEP_IDLE) && armed_r && !i_cancel && i_done && i_preamble &&
      cell_seen_r && i_cell.valid && !i_cell.flat && i_short_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
    end else if (i_arm) begin
      armed_r <= 1'b1;
    end else if (i_cancel || i_done) begin
      armed_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_arm) begin
      handoff_energy_r <= i_energy;
      handoff_noise_r  <= i_noise;
    end
    if (start) begin
      freq_r        <= i_freq;
      cell_energy_r <= i_cell.energy;
      run_noise_r   <= i_run_noise;
    end
    base_r <= i_centre - HALF_BIN;
  end

  // Compare the two cells, each against the noise sum of its own result
  // The preamble run requantizes more coarsely and has one dwell where the search round has K1, so
  // raw energies do not compare. The run's cell must exceed twice the hand-off's in this measure,
  // E_run x noise_handoff > 2 E_handoff x noise_run, formed exactly while the fraction runs.
  always_comb begin
    factor_energy = cell_energy_r;
    factor_noise  = handoff_noise_r[HALF_NOISE_W-1:0];
    case (grow_r)
      GROW_RUN_HIGH: factor_noise = handoff_noise_r[NOISE_W-1:HALF_NOISE_W];
      GROW_HANDOFF_LOW: begin
        factor_energy = handoff_energy_r;
        factor_noise  = run_noise_r[HALF_NOISE_W-1:0];
      end
      GROW_HANDOFF_HIGH: begin
        factor_energy = handoff_energy_r;
        factor_noise  = run_noise_r[NOISE_W-1:HALF_NOISE_W];
      end
      default: begin
      end
    endcase
  end

  assign cell_product   = {cell_high_r, cell_low_r};
  assign handoff_double = {handoff_high_r, handoff_low_r, 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grow_r <= GROW_IDLE;
    end else if (start) begin
      grow_r <= GROW_RUN_LOW;
    end else if (grow_r == GROW_HIGH) begin
      grow_r <= GROW_IDLE;
    end else if (grow_r != GROW_IDLE) begin
      grow_r <= grow_e'(grow_r + 3'd1);
    end
  end

  always_ff @(posedge i_clk) begin
    product_r <= factor_energy * factor_noise;
    case (grow_r)
      GROW_RUN_HIGH: begin
        cell_low_r   <= product_r[ACQ_CELL_W-1:0];
        cell_carry_r <= product_r[PRODUCT_W-1:ACQ_CELL_W];
      end
      GROW_HANDOFF_LOW: begin
        cell_high_r <= product_r + PRODUCT_W'(cell_carry_r);
      end
      GROW_HANDOFF_HIGH: begin
        handoff_low_r <= product_r[ACQ_CELL_W-1:0];
        cell_carry_r  <= product_r[PRODUCT_W-1:ACQ_CELL_W];
      end
      GROW_SUM: begin
        handoff_high_r <= product_r + PRODUCT_W'(cell_carry_r);
      end
      GROW_LOW: begin
        low_above_r <= cell_product[SPLIT_W-1:0] > handoff_double[SPLIT_W-1:0];
      end
      GROW_HIGH: begin
        grown_r <= ({1'b0, cell_product[NOISE_W+ACQ_CELL_W-1:SPLIT_W]} >
                    handoff_double[NOISE_W+ACQ_CELL_W:SPLIT_W]) ||
            (({1'b0, cell_product[NOISE_W+ACQ_CELL_W-1:SPLIT_W]} ==
              handoff_double[NOISE_W+ACQ_CELL_W:SPLIT_W]) && low_above_r);
      end
      default: begin
      end
    endcase
  end

  // Place the carrier between the winning bin and its neighbours
  snf_dwell_fraction u_fraction (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (start),
      .i_below   (i_cell.energy_below),
      .i_peak    (i_cell.energy),
      .i_above   (i_cell.energy_above),
      .o_done    (fraction_done),
      .o_fraction(fraction)
  );

  assign bin_word = {{(FREQ_W - SPAN_W) {bin_r[BIN_W-1]}}, bin_r, BIN_SHIFT'(0)};
  assign fraction_word = {
    {(FREQ_W - FRACTION_BITS - 1 - FRACTION_SHIFT) {fraction[FRACTION_BITS]}},
    fraction,
    FRACTION_SHIFT'(0)
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
    end else if (i_cancel) begin
      step_r <= STEP_IDLE;
    end else begin
      case (step_r)
        STEP_IDLE: begin
          if (start) step_r <= STEP_FRACTION;
        end
        STEP_FRACTION: begin
          if (fraction_done) step_r <= STEP_CORRECT;
        end
        STEP_CORRECT: step_r <= STEP_MOVE;
        STEP_MOVE:    step_r <= STEP_WRAP;
        STEP_WRAP:    step_r <= STEP_PLACE;
        STEP_PLACE:   step_r <= STEP_DIFFER;
        STEP_DIFFER:  step_r <= STEP_JUDGE;
        STEP_JUDGE:   step_r <= (!i_fll_on || (grown_r && far)) ? STEP_ISSUE : STEP_IDLE;
        STEP_ISSUE:   step_r <= STEP_IDLE;
        default:      step_r <= STEP_IDLE;
      endcase
    end
  end

  // Datapath, one add per step
  always_ff @(posedge i_clk) begin
    case (step_r)
      STEP_IDLE: begin
        if (start) bin_r <= i_cell.location.bin;
      end
      STEP_CORRECT: begin
        correction_r <= bin_word + fraction_word;
      end
      STEP_MOVE: begin
        word_r <= cell_freq_r + correction_r;
      end
      STEP_WRAP: begin
        offset_r <= word_r - base_r;
      end
      STEP_PLACE: begin
        // Keep the word in the range the hand-off gives, the search centre -8.5 to +7.5 bins
        // The run sees the carrier modulo 16 bins, and the search that found the burst covers
        // those 16 bins only, so a hand-off more than 8 bins off is brought back into it.
        word_r <= base_r + {{(FREQ_W - SPAN_W) {offset_r[SPAN_W-1]}}, offset_r[SPAN_W-1:0]};
      end
      STEP_DIFFER: begin
        difference_r <= word_r - freq_r;
      end
      default: begin
      end
    endcase
  end

  // Set the word beyond half a bin from the word in use with the FLL on, or always with it off
  // A closer estimate is left to the FLL, whose pull-in from the hand-off is already under way
  // and would be cut short by a late restart.
  assign far = difference_r[FREQ_W-1] ? (~difference_r[FREQ_W-2:BIN_SHIFT-1] != '0) :
      ((difference_r[FREQ_W-2:BIN_SHIFT] != '0) ||
       (difference_r[BIN_SHIFT-1] && difference_r[BIN_SHIFT-2:0] != '0));

  assign o_set_valid = (step_r == STEP_ISSUE) && !i_cancel;
  assign o_set_freq = word_r;

`ifndef SYNTHESIS
  // The cell comparison is done before the word is judged
  a_grown_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r == STEP_JUDGE |->
      grow_r == GROW_IDLE)
  else $error("snf_dwell_refine: cell comparison still running at the judgement");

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
