// Acquisition peak search

module snf_acq_peaks
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Run setup, held for the run
    input logic                  i_start,
    input logic                  i_path,
    input logic                  i_verify,
    input logic  [NUM_PEAKS-1:0] i_verify_mask,
    input cell_t [NUM_PEAKS-1:0] i_verify_location,

    // Final words in offset order
    input logic                  i_valid,
    input logic                  i_end,
    input logic [  OFFSET_W-1:0] i_offset,
    input logic [ACQ_CELL_W-1:0] i_energy[ACQ_BINS],

    // Results
    output logic                  o_done,
    output peak_t [NUM_PEAKS-1:0] o_peak,
    output logic  [  NOISE_W-1:0] o_noise
);

  localparam int DONE_STAGES = 4;
  localparam int QUARTERS = ACQ_BINS / 4;
  localparam int QUARTER_SUM_W = ACQ_CELL_W + 2;
  localparam int WORD_SUM_W = ACQ_CELL_W + 4;
  localparam int SUPPRESS = 2;

  typedef struct packed {
    logic [ACQ_CELL_W-1:0] energy;
    logic [BIN_W-1:0]      bin;
  } best_t;

  // Larger of two, ties to the first
  function automatic best_t pick(input best_t first, input best_t second);
    return (second.energy > first.energy) ? second : first;
  endfunction

  // Maximum over bins, first half of the tree
  best_t quarter_best_r[QUARTERS];
  logic [ACQ_CELL_W-1:0] bin0_energy_r;
  logic [OFFSET_W-1:0] max_offset_r;
  logic max_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) max_valid_r <= 1'b0;
    else max_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int q = 0; q < QUARTERS; q++) begin
        quarter_best_r[q] <= pick(
            pick(
                '{i_energy[4*q], BIN_W'(4 * q)}, '{i_energy[4*q+1], BIN_W'(4 * q + 1)}
            ),
            pick(
                '{i_energy[4*q+2], BIN_W'(4 * q + 2)}, '{i_energy[4*q+3], BIN_W'(4 * q + 3)})
        );
      end
      bin0_energy_r <= i_energy[0];
      max_offset_r  <= i_offset;
    end
  end

  // Maximum over bins, second half, bin 0 alone in path mode
  best_t candidate_r;
  logic [OFFSET_W-1:0] candidate_offset_r;
  logic candidate_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) candidate_valid_r <= 1'b0;
    else candidate_valid_r <= max_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (max_valid_r) begin
      if (i_path) begin
        candidate_r <= '{bin0_energy_r, BIN_W'(0)};
      end else begin
        candidate_r <= pick(pick(quarter_best_r[0], quarter_best_r[1]),
                            pick(quarter_best_r[2], quarter_best_r[3]));
      end
      candidate_offset_r <= max_offset_r;
    end
  end

  // Peak list, best first
  peak_t [NUM_PEAKS-1:0] list_r;
  logic [NUM_PEAKS-1:0] above;
  logic [NUM_PEAKS-1:0] near;
  logic [NUM_PEAKS-1:0] reach;
  logic [NUM_PEAKS-1:1] insert;
  logic take;
  peak_t candidate_peak;

  assign candidate_peak.valid = 1'b1;
  assign candidate_peak.energy = candidate_r.energy;
  assign candidate_peak.location.offset = candidate_offset_r;
  assign candidate_peak.location.bin = candidate_r.bin;

  // Rank against each entry, equal energy keeps the earlier offset ahead
  always_comb begin
    for (int i = 0; i < NUM_PEAKS; i++) begin
      above[i] = !list_r[i].valid || (candidate_r.energy > list_r[i].energy);
      near[i] = list_r[i].valid &&
          ((candidate_offset_r - list_r[i].location.offset) <= OFFSET_W'(SUPPRESS));
    end
  end

  // Entries up to the one a neighbour replaces move down, the rest stay
  always_comb begin
    reach[NUM_PEAKS-1] = !(|near) || near[NUM_PEAKS-1];
    for (int i = NUM_PEAKS - 2; i >= 0; i--) reach[i] = reach[i+1] || near[i];
    take = (|near) ? |(near & above) : above[NUM_PEAKS-1];
    for (int i = 1; i < NUM_PEAKS; i++) insert[i] = above[i] && !above[i-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      list_r <= '0;
    end else if (candidate_valid_r && take) begin
      if (above[0]) list_r[0] <= candidate_peak;
      for (int i = 1; i < NUM_PEAKS; i++) begin
        if (above[i] && reach[i]) list_r[i] <= insert[i] ? candidate_peak : list_r[i-1];
      end
    end
  end

  // Noise sum over every final cell
  logic [QUARTER_SUM_W-1:0] quarter_sum_r[QUARTERS];
  logic [WORD_SUM_W-1:0] word_sum_r;
  logic noise_valid_r;
  logic [NOISE_W-1:0] noise_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int q = 0; q < QUARTERS; q++) begin
        quarter_sum_r[q] <= QUARTER_SUM_W'(i_energy[4*q]) + QUARTER_SUM_W'(i_energy[4*q+1]) +
            QUARTER_SUM_W'(i_energy[4*q+2]) + QUARTER_SUM_W'(i_energy[4*q+3]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (max_valid_r) begin
      word_sum_r <= WORD_SUM_W'(quarter_sum_r[0]) + WORD_SUM_W'(quarter_sum_r[1]) +
          WORD_SUM_W'(quarter_sum_r[2]) + WORD_SUM_W'(quarter_sum_r[3]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) noise_valid_r <= 1'b0;
    else noise_valid_r <= max_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) noise_r <= '0;
    else if (noise_valid_r) noise_r <= noise_r + NOISE_W'(word_sum_r);
  end

  // Verify capture, one unit per candidate
  peak_t [NUM_PEAKS-1:0] capture_r;

  for (genvar c = 0; c < NUM_PEAKS; c++) begin : g_capture
    logic [BIN_W-1:0] bin_low;
    logic [BIN_W-1:0] bin_mid;
    logic [BIN_W-1:0] bin_high;
    logic [OFFSET_W:0] offset_plus;
    logic [OFFSET_W:0] location_plus;
    best_t low_r;
    best_t mid_r;
    best_t high_r;
    best_t pair_r;
    best_t high_d_r;
    best_t best_r;
    logic [OFFSET_W-1:0] offset_r[3];
    logic [2:0] match_r;

    // Three bins around the location in ascending bin order, so ties go to the lower number
    always_comb begin
      bin_low  = i_verify_location[c].bin - BIN_W'(1);
      bin_mid  = i_verify_location[c].bin;
      bin_high = i_verify_location[c].bin + BIN_W'(1);
      if (i_verify_location[c].bin == '0) begin
        bin_low  = '0;
        bin_mid  = BIN_W'(1);
        bin_high = '1;
      end else if (i_verify_location[c].bin == '1) begin
        bin_low  = '0;
        bin_mid  = BIN_W'(ACQ_BINS - 2);
        bin_high = '1;
      end
    end

    // Offset reach one of the location
    assign offset_plus   = {1'b0, i_offset} + (OFFSET_W + 1)'(1);
    assign location_plus = {1'b0, i_verify_location[c].offset} + (OFFSET_W + 1)'(1);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        match_r <= '0;
      end else begin
        match_r <= {
          match_r[1:0],
          i_valid && i_verify && i_verify_mask[c] &&
                                  (offset_plus >= {1'b0, i_verify_location[c].offset}) &&
                                  ({1'b0, i_offset} <= location_plus)
        };
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        low_r <= '{i_energy[bin_low], bin_low};
        mid_r <= '{i_energy[bin_mid], bin_mid};
        high_r <= '{i_energy[bin_high], bin_high};
        offset_r[0] <= i_offset;
      end
      if (match_r[0]) begin
        pair_r <= pick(low_r, mid_r);
        high_d_r <= high_r;
        offset_r[1] <= offset_r[0];
      end
      if (match_r[1]) begin
        best_r <= pick(pair_r, high_d_r);
        offset_r[2] <= offset_r[1];
      end
    end

    // Keep the largest, the earlier offset wins a tie
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_start) begin
        capture_r[c] <= '0;
      end else if (match_r[2] && (!capture_r[c].valid || best_r.energy > capture_r[c].energy)) begin
        capture_r[c].valid <= 1'b1;
        capture_r[c].energy <= best_r.energy;
        capture_r[c].location.offset <= offset_r[2];
        capture_r[c].location.bin <= best_r.bin;
      end
    end
  end

  // Results once the last word has passed every stage
  logic [DONE_STAGES-1:0] end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) end_r <= '0;
    else end_r <= {end_r[DONE_STAGES-2:0], i_valid && i_end};
  end

  assign o_done  = end_r[DONE_STAGES-1];
  assign o_peak  = i_verify ? capture_r : list_r;
  assign o_noise = noise_r;

`ifndef SYNTHESIS
  // Listed entries stay sorted and more than one chip apart
  logic list_ordered;

  always_comb begin
    list_ordered = 1'b1;
    for (int i = 1; i < NUM_PEAKS; i++) begin
      if (list_r[i].valid && (!list_r[i-1].valid || list_r[i].energy > list_r[i-1].energy)) begin
        list_ordered = 1'b0;
      end
      for (int j = 0; j < i; j++) begin
        if (list_r[i].valid && list_r[j].valid &&
            (list_r[i].location.offset - list_r[j].location.offset <= OFFSET_W'(SUPPRESS) ||
             list_r[j].location.offset - list_r[i].location.offset <= OFFSET_W'(SUPPRESS))) begin
          list_ordered = 1'b0;
        end
      end
    end
  end

  a_list_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_ordered)
  else $error("snf_acq_peaks: peak list out of order or entries reach one chip");

  // Candidates come in rising offset order, which the neighbour test relies on
  logic offsets_rise;

  always_comb begin
    offsets_rise = 1'b1;
    for (int i = 0; i < NUM_PEAKS; i++) begin
      if (list_r[i].valid && candidate_offset_r <= list_r[i].location.offset) offsets_rise = 1'b0;
    end
  end

  a_offsets_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) candidate_valid_r |-> offsets_rise)
  else $error("snf_acq_peaks: offset %0d does not follow the listed ones", candidate_offset_r);
`endif

endmodule
