// Acquisition peak search

module snf_acq_peaks
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Setup of the run in progress, taken with offset 0 of its last dwell
    input logic                  i_path,
    input logic                  i_whole,
    input logic  [ OFFSET_W-1:0] i_centre,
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
    output peak_t                 o_centre,
    output peak_t                 o_strongest,
    output logic  [  NOISE_W-1:0] o_noise
);

  localparam int DONE_STAGES = 4;
  localparam int QUARTERS = ACQ_BINS / 4;
  localparam int QUARTER_SUM_W = ACQ_CELL_W + 2;
  localparam int WORD_SUM_W = ACQ_CELL_W + 4;
  localparam int LIMIT_W = WORD_SUM_W + 2;
  localparam int FLAT_SCALE = 5;
  localparam int SUPPRESS = 2;

  typedef struct packed {
    logic [ACQ_CELL_W-1:0] energy;
    logic [BIN_W-1:0]      bin;
    logic [ACQ_CELL_W-1:0] below;
    logic [ACQ_CELL_W-1:0] above;
  } best_t;

  // Bin k with its neighbours k - 1 and k + 1 modulo 16
  function automatic best_t bin_of(input logic [ACQ_CELL_W-1:0] energy[ACQ_BINS],
                                   input logic [BIN_W-1:0] bin);
    return '{energy[bin], bin, energy[bin-BIN_W'(1)], energy[bin+BIN_W'(1)]};
  endfunction

  // Larger of two, ties to the first
  function automatic best_t pick(input best_t first, input best_t second);
    return (second.energy > first.energy) ? second : first;
  endfunction

  // Hold the run setup while its last dwell streams past, so the next run can take over behind it
  logic restart;
  logic path_r;
  logic whole_r;
  logic [OFFSET_W-1:0] centre_offset_r;
  logic verify_r;
  logic [NUM_PEAKS-1:0] mask_r;
  cell_t [NUM_PEAKS-1:0] location_r;
  logic verify_now;
  logic [NUM_PEAKS-1:0] mask_now;
  cell_t [NUM_PEAKS-1:0] location_now;

  assign restart = i_valid && (i_offset == '0);
  assign verify_now = restart ? i_verify : verify_r;
  assign mask_now = restart ? i_verify_mask : mask_r;
  assign location_now = restart ? i_verify_location : location_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      path_r <= 1'b0;
      whole_r <= 1'b0;
      centre_offset_r <= '0;
      verify_r <= 1'b0;
      mask_r <= '0;
      location_r <= '0;
    end else if (restart) begin
      path_r <= i_path;
      whole_r <= i_whole;
      centre_offset_r <= i_centre;
      verify_r <= i_verify;
      mask_r <= i_verify_mask;
      location_r <= i_verify_location;
    end
  end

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
                bin_of(i_energy, BIN_W'(4 * q)), bin_of(i_energy, BIN_W'(4 * q + 1))
            ),
            pick(
                bin_of(i_energy, BIN_W'(4 * q + 2)), bin_of(i_energy, BIN_W'(4 * q + 3)))
        );
      end
      bin0_energy_r <= i_energy[0];
      max_offset_r  <= i_offset;
    end
  end

  // Maximum over bins, second half, bin 0 alone in path mode
  best_t all_bins;
  best_t all_bins_r;
  best_t candidate_r;
  logic [OFFSET_W-1:0] candidate_offset_r;
  logic candidate_valid_r;
  logic max_end_r;
  logic candidate_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      candidate_valid_r <= 1'b0;
      max_end_r <= 1'b0;
      candidate_end_r <= 1'b0;
    end else begin
      candidate_valid_r <= max_valid_r;
      max_end_r <= i_valid && i_end;
      candidate_end_r <= max_valid_r && max_end_r;
    end
  end

  assign all_bins = pick(
      pick(quarter_best_r[0], quarter_best_r[1]), pick(quarter_best_r[2], quarter_best_r[3])
  );

  always_ff @(posedge i_clk) begin
    if (max_valid_r) begin
      if (path_r) begin
        candidate_r <= '{bin0_energy_r, BIN_W'(0), ACQ_CELL_W'(0), ACQ_CELL_W'(0)};
      end else begin
        candidate_r <= all_bins;
      end
      all_bins_r <= all_bins;
      candidate_offset_r <= max_offset_r;
    end
  end

  // Sum of the 16 bins of every offset
  logic [QUARTER_SUM_W-1:0] quarter_sum_r[QUARTERS];
  logic [WORD_SUM_W-1:0] word_sum_r;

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

  // Peak list, best first, with the run of equal cells that ends each entry
  typedef struct packed {
    logic [OFFSET_W-1:0] last;
    logic                even;
  } run_t;

  peak_t [NUM_PEAKS-1:0] list_r;
  run_t [NUM_PEAKS-1:0] run_r;
  logic [NUM_PEAKS-1:0] above;
  logic [NUM_PEAKS-1:0] near;
  logic [NUM_PEAKS-1:0] extend;
  logic [NUM_PEAKS-1:0] reach;
  logic [NUM_PEAKS-1:1] insert;
  logic take;
  peak_t candidate_peak;
  run_t candidate_run;

  assign candidate_peak.valid = 1'b1;
  assign candidate_peak.energy = candidate_r.energy;
  assign candidate_peak.location.offset = candidate_offset_r;
  assign candidate_peak.location.bin = candidate_r.bin;
  assign candidate_peak.flat = 1'b0;
  assign candidate_peak.energy_below = candidate_r.below;
  assign candidate_peak.energy_above = candidate_r.above;

  // Flat limit of the candidate, 1.5 times the mean bin of its offset scaled by 32
  logic [LIMIT_W-1:0] candidate_limit;
  logic [LIMIT_W-1:0] limit_r[NUM_PEAKS];
  logic [LIMIT_W-1:0] limit_nxt[NUM_PEAKS];

  assign candidate_limit = LIMIT_W'(word_sum_r) + (LIMIT_W'(word_sum_r) << 1);

  assign candidate_run.last = candidate_offset_r;
  assign candidate_run.even = 1'b0;

  // Rank against each entry, equal energy keeps the earlier offset ahead
  // An equal cell right after an entry's run extends the run, and the entry is named by the
  // centre of its run. Saturated cells around a strong path then point at its middle.
  always_comb begin
    for (int i = 0; i < NUM_PEAKS; i++) begin
      above[i] = !list_r[i].valid || (candidate_r.energy > list_r[i].energy);
      near[i] = list_r[i].valid && ((candidate_offset_r - run_r[i].last) <= OFFSET_W'(SUPPRESS));
      extend[i] = list_r[i].valid && (candidate_r.energy == list_r[i].energy) &&
          (candidate_offset_r == run_r[i].last + OFFSET_W'(1));
    end
  end

  // Entries up to the one a neighbour replaces move down, the rest stay
  peak_t [NUM_PEAKS-1:0] list_nxt;
  run_t  [NUM_PEAKS-1:0] run_nxt;

  always_comb begin
    reach[NUM_PEAKS-1] = !(|near) || near[NUM_PEAKS-1];
    for (int i = NUM_PEAKS - 2; i >= 0; i--) reach[i] = reach[i+1] || near[i];
    take = !(|extend) && ((|near) ? |(near & above) : above[NUM_PEAKS-1]);
    for (int i = 1; i < NUM_PEAKS; i++) insert[i] = above[i] && !above[i-1];
    list_nxt  = list_r;
    run_nxt   = run_r;
    limit_nxt = limit_r;
    for (int i = 0; i < NUM_PEAKS; i++) begin
      if (extend[i]) begin
        run_nxt[i].last = candidate_offset_r;
        run_nxt[i].even = !run_r[i].even;
        if (run_r[i].even) list_nxt[i].location.offset = list_r[i].location.offset + OFFSET_W'(1);
      end
    end
    if (take) begin
      if (above[0]) begin
        list_nxt[0]  = candidate_peak;
        run_nxt[0]   = candidate_run;
        limit_nxt[0] = candidate_limit;
      end
      for (int i = 1; i < NUM_PEAKS; i++) begin
        if (above[i] && reach[i]) begin
          list_nxt[i]  = insert[i] ? candidate_peak : list_r[i-1];
          run_nxt[i]   = insert[i] ? candidate_run : run_r[i-1];
          limit_nxt[i] = insert[i] ? candidate_limit : limit_r[i-1];
        end
      end
    end
  end

  // Keep the finished list and start the next one empty
  peak_t [NUM_PEAKS-1:0] list_result_r;
  logic  [  LIMIT_W-1:0] limit_result_r[NUM_PEAKS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      list_r  <= '0;
      run_r   <= '0;
      limit_r <= '{default: '0};
    end else if (candidate_valid_r) begin
      list_r  <= candidate_end_r ? '0 : list_nxt;
      run_r   <= candidate_end_r ? '0 : run_nxt;
      limit_r <= candidate_end_r ? '{default: '0} : limit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_result_r  <= '0;
      limit_result_r <= '{default: '0};
    end else if (candidate_valid_r && candidate_end_r) begin
      list_result_r  <= list_nxt;
      limit_result_r <= limit_nxt;
    end
  end

  // Mark entries below their flat limit, in the spare cycle before done
  logic  [NUM_PEAKS-1:0] flat_r;
  peak_t [NUM_PEAKS-1:0] list_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flat_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PEAKS; i++) begin
        flat_r[i] <= list_result_r[i].valid &&
            ((LIMIT_W'(list_result_r[i].energy) << FLAT_SCALE) < limit_result_r[i]);
      end
    end
  end

  always_comb begin
    list_out = list_result_r;
    for (int i = 0; i < NUM_PEAKS; i++) list_out[i].flat = flat_r[i];
  end

  // Noise sum over every final cell
  logic noise_valid_r;
  logic [NOISE_W-1:0] noise_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) noise_valid_r <= 1'b0;
    else noise_valid_r <= max_valid_r;
  end

  logic [NOISE_W-1:0] noise_nxt;
  logic [NOISE_W-1:0] noise_result_r;

  assign noise_nxt = noise_r + NOISE_W'(word_sum_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) noise_r <= '0;
    else if (noise_valid_r) noise_r <= candidate_end_r ? '0 : noise_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) noise_result_r <= '0;
    else if (noise_valid_r && candidate_end_r) noise_result_r <= noise_nxt;
  end

  // Verify capture, one unit per candidate
  peak_t [NUM_PEAKS-1:0] capture_r;
  peak_t [NUM_PEAKS-1:0] capture_result_r;
  logic capture_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) capture_end_r <= 1'b0;
    else capture_end_r <= candidate_valid_r && candidate_end_r;
  end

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
    peak_t capture_nxt;

    // Three bins around the location in ascending bin order, so ties go to the lower number
    always_comb begin
      bin_low  = location_now[c].bin - BIN_W'(1);
      bin_mid  = location_now[c].bin;
      bin_high = location_now[c].bin + BIN_W'(1);
      if (location_now[c].bin == '0) begin
        bin_low  = '0;
        bin_mid  = BIN_W'(1);
        bin_high = '1;
      end else if (location_now[c].bin == '1) begin
        bin_low  = '0;
        bin_mid  = BIN_W'(ACQ_BINS - 2);
        bin_high = '1;
      end
    end

    // Offset reach one of the location
    assign offset_plus   = {1'b0, i_offset} + (OFFSET_W + 1)'(1);
    assign location_plus = {1'b0, location_now[c].offset} + (OFFSET_W + 1)'(1);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        match_r <= '0;
      end else begin
        match_r <= {
          match_r[1:0],
          i_valid && verify_now && mask_now[c] &&
                                  (offset_plus >= {1'b0, location_now[c].offset}) &&
                                  ({1'b0, i_offset} <= location_plus)
        };
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        low_r <= bin_of(i_energy, bin_low);
        mid_r <= bin_of(i_energy, bin_mid);
        high_r <= bin_of(i_energy, bin_high);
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
    always_comb begin
      capture_nxt = capture_r[c];
      if (match_r[2] && (!capture_r[c].valid || best_r.energy > capture_r[c].energy)) begin
        capture_nxt.valid = 1'b1;
        capture_nxt.energy = best_r.energy;
        capture_nxt.location.offset = offset_r[2];
        capture_nxt.location.bin = best_r.bin;
        capture_nxt.energy_below = best_r.below;
        capture_nxt.energy_above = best_r.above;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) capture_r[c] <= '0;
      else capture_r[c] <= capture_end_r ? '0 : capture_nxt;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) capture_result_r[c] <= '0;
      else if (capture_end_r) capture_result_r[c] <= capture_nxt;
    end
  end

  // Captures of a whole run over every bin, centre first
  // Finger 0's chip lies at offset N/2 of a preamble run, and the filter then holds the burst
  // whole, so channel control checks the hand-off's carrier word against the centre cell, the
  // largest of the offsets within one of N/2. The strongest cell of the whole window adds the
  // estimate of another path.
  localparam int WHOLE_CAPTURES = 2;

  logic [OFFSET_W:0] candidate_plus;
  logic [OFFSET_W:0] centre_plus;
  logic [WHOLE_CAPTURES-1:0] held_match;
  peak_t held_r[WHOLE_CAPTURES];
  peak_t held_nxt[WHOLE_CAPTURES];
  peak_t held_result_r[WHOLE_CAPTURES];
  logic [LIMIT_W-1:0] held_limit_r[WHOLE_CAPTURES];
  logic [LIMIT_W-1:0] held_limit_nxt[WHOLE_CAPTURES];
  logic [LIMIT_W-1:0] held_limit_result_r[WHOLE_CAPTURES];
  logic [WHOLE_CAPTURES-1:0] held_flat_r;

  assign candidate_plus = {1'b0, candidate_offset_r} + (OFFSET_W + 1)'(1);
  assign centre_plus = {1'b0, centre_offset_r} + (OFFSET_W + 1)'(1);
  assign held_match[0] = whole_r && (candidate_plus >= {1'b0, centre_offset_r}) &&
      ({1'b0, candidate_offset_r} <= centre_plus);
  assign held_match[1] = whole_r;

  for (genvar w = 0; w < WHOLE_CAPTURES; w++) begin : g_held
    // Keep the largest, the earlier offset wins a tie
    always_comb begin
      held_nxt[w] = held_r[w];
      held_limit_nxt[w] = held_limit_r[w];
      if (held_match[w] && (!held_r[w].valid || all_bins_r.energy > held_r[w].energy)) begin
        held_nxt[w].valid = 1'b1;
        held_nxt[w].energy = all_bins_r.energy;
        held_nxt[w].location.offset = candidate_offset_r;
        held_nxt[w].location.bin = all_bins_r.bin;
        held_nxt[w].flat = 1'b0;
        held_nxt[w].energy_below = all_bins_r.below;
        held_nxt[w].energy_above = all_bins_r.above;
        held_limit_nxt[w] = candidate_limit;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        held_r[w] <= '0;
        held_limit_r[w] <= '0;
      end else if (candidate_valid_r) begin
        held_r[w] <= candidate_end_r ? '0 : held_nxt[w];
        held_limit_r[w] <= candidate_end_r ? '0 : held_limit_nxt[w];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_result_r[w] <= '0;
        held_limit_result_r[w] <= '0;
      end else if (candidate_valid_r && candidate_end_r) begin
        held_result_r[w] <= held_nxt[w];
        held_limit_result_r[w] <= held_limit_nxt[w];
      end
    end

    // Mark the capture flat as the list entries
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_flat_r[w] <= 1'b0;
      end else begin
        held_flat_r[w] <= held_result_r[w].valid &&
            ((LIMIT_W'(held_result_r[w].energy) << FLAT_SCALE) < held_limit_result_r[w]);
      end
    end
  end

  always_comb begin
    o_centre = held_result_r[0];
    o_centre.flat = held_flat_r[0];
    o_strongest = held_result_r[1];
    o_strongest.flat = held_flat_r[1];
  end

  // Results once the last word has passed every stage
  logic [DONE_STAGES-1:0] end_r;

  logic end_verify_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) end_r <= '0;
    else end_r <= {end_r[DONE_STAGES-2:0], i_valid && i_end};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) end_verify_r <= 1'b0;
    else if (i_valid && i_end) end_verify_r <= verify_now;
  end

  assign o_done  = end_r[DONE_STAGES-1];
  assign o_peak  = end_verify_r ? capture_result_r : list_out;
  assign o_noise = noise_result_r;

`ifndef SYNTHESIS
  // Listed entries stay sorted and more than one chip apart. The differences take one more bit,
  // so offsets 0 and 2,047 of a 2,048-offset window are not neighbours.
  logic list_ordered;

  always_comb begin
    list_ordered = 1'b1;
    for (int i = 1; i < NUM_PEAKS; i++) begin
      if (list_r[i].valid && (!list_r[i-1].valid || list_r[i].energy > list_r[i-1].energy)) begin
        list_ordered = 1'b0;
      end
      for (int j = 0; j < i; j++) begin
        if (list_r[i].valid && list_r[j].valid &&
            (({1'b0, list_r[i].location.offset} - {1'b0, list_r[j].location.offset}) <=
             (OFFSET_W + 1)'(SUPPRESS) ||
             ({1'b0, list_r[j].location.offset} - {1'b0, list_r[i].location.offset}) <=
             (OFFSET_W + 1)'(SUPPRESS))) begin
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
