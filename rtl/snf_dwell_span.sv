// Symbols and threshold of a path run

module snf_dwell_span
  import snf_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic [        SF_W-1:0] i_sf,
    input  logic [             4:0] i_segments,
    input  logic [      OFFSET_W:0] i_window,
    input  logic [    THRESH_W-1:0] i_thresh,
    output logic [ACQ_DWELLS_W-1:0] o_dwells,
    output logic [    THRESH_W-1:0] o_thresh,
    output logic [ACQ_DWELLS_W-1:0] o_reacq_dwells,
    output logic [    THRESH_W-1:0] o_reacq_thresh,
    output logic                    o_slots
);

  localparam int SPAN_STEPS = 6;
  localparam int STEP_W = $clog2(SPAN_STEPS);
  localparam int SCALES = 10;
  localparam int SCALE_INDEX_W = 4;
  localparam int SCALE_W = 16;
  localparam int REF_W = SF_W + 1;
  localparam int CHIPS_W = OFFSET_W + 1;
  localparam int SLOTS_W = 5;
  localparam int SF_LOG_W = 3;
  // Chips a run correlates, with one symbol a dwell and with one in every segment
  localparam int RUN_CHIPS = 1024;
  localparam int SLOT_RUN_CHIPS = 2048;
  // The same for a run in REACQ, an eighth. The path sought there is the tracked path alone, whose
  // cell stands far above the mean cell, and a run must end soon after the path comes back.
  localparam int REACQ_RUN_CHIPS = RUN_CHIPS / 8;
  localparam int REACQ_SLOT_RUN_CHIPS = SLOT_RUN_CHIPS / 8;

  // Threshold of 2^k symbols over that of one symbol, 0.16, rounded up. A cell made of the main
  // path's own chips is a real sum, so 2^k symbols spread as much as 2^(k-1) of complex noise.
  localparam logic [SCALE_W-1:0] SCALE[SCALES] = '{
      16'd0,
      16'd0,
      16'd41324,
      16'd27635,
      16'd19712,
      16'd14993,
      16'd12093,
      16'd10259,
      16'd9069,
      16'd8281
  };

  // The same times 9/8, rounded up, for runs with a symbol in every segment. Beside a strong main
  // path the mean cell sits below the cells of whole-chip delays, because the half-chip cells
  // hold less of the main path's energy.
  localparam logic [SCALE_W-1:0] SLOT_SCALE[SCALES] = '{
      16'd0,
      16'd0,
      16'd46490,
      16'd31090,
      16'd22176,
      16'd16868,
      16'd13605,
      16'd11542,
      16'd10203,
      16'd9317
  };

  logic [REF_W-1:0] chips;
  logic [REF_W-1:0] length;
  logic [SF_LOG_W-1:0] sf_log;
  logic slots;
  logic [CHIPS_W-1:0] half_window;
  logic [SLOTS_W-1:0] per_dwell;
  logic [REF_W-1:0] dwell_chips;
  logic [REF_W+SPAN_STEPS-1:0] run_chips;
  logic [STEP_W-1:0] step;
  logic [STEP_W-1:0] step_max;
  logic [STEP_W-1:0] reacq_step;
  logic [SCALE_INDEX_W-1:0] symbols_log;
  logic [SCALE_INDEX_W-1:0] scale_index;
  logic [SCALE_INDEX_W-1:0] reacq_index;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] reacq_step_r;
  logic [SCALE_INDEX_W-1:0] scale_index_r;
  logic [SCALE_INDEX_W-1:0] reacq_index_r;
  logic slots_r;
  logic [SCALE_W-1:0] scale;
  logic [SCALE_W-1:0] reacq_scale;
  logic [THRESH_W-1:0] base_r;
  logic [THRESH_W+SCALE_W-1:0] product_r;
  logic [THRESH_W+SCALE_W-1:0] reacq_product_r;
  logic [THRESH_W-1:0] thresh_r;
  logic [THRESH_W-1:0] reacq_thresh_r;

  // Take the live reference length L = min(SF, M)
  assign chips  = REF_W'({i_segments, 6'd0});
  assign length = (REF_W'(i_sf) < chips) ? REF_W'(i_sf) : chips;

  // Put one symbol in every segment when SF is 4 to 64, a power of two dividing N/2, as the
  // acquisition engine does. A dwell then adds min(M/64, N/(2 SF)) symbols that no other dwell
  // of the run has seen.
  always_comb begin
    sf_log = '0;
    for (int e = 2; e <= 6; e++) begin
      if (i_sf == SF_W'(1 << e)) sf_log = SF_LOG_W'(e);
    end
    half_window = CHIPS_W'(i_window >> 1);
    slots = (sf_log != '0) && ((half_window[5:0] & (i_sf[5:0] - 6'd1)) == '0);
    per_dwell = SLOTS_W'(1);
    if (slots) begin
      per_dwell = ((half_window >> sf_log) < CHIPS_W'(i_segments)) ?
          SLOTS_W'(half_window >> sf_log) : i_segments;
    end
    dwell_chips = slots ? REF_W'(per_dwell) << sf_log : length;
  end

  // Double the dwells until the run correlates enough chips. Long windows take fewer dwells, so
  // that a run stays within about 8,192 samples.
  always_comb begin
    step_max = STEP_W'(SPAN_STEPS - 1);
    for (int k = 1; k < SPAN_STEPS - 2; k++) begin
      if (i_window > (OFFSET_W + 1)'(256 << (k - 1))) step_max = STEP_W'(SPAN_STEPS - 1 - k);
    end
    step = '0;
    reacq_step = '0;
    for (int k = 1; k < SPAN_STEPS; k++) begin
      run_chips = (REF_W + SPAN_STEPS)'(dwell_chips) << (k - 1);
      if (run_chips < (REF_W + SPAN_STEPS)'(slots ? SLOT_RUN_CHIPS : RUN_CHIPS) &&
          STEP_W'(k) <= step_max) begin
        step = STEP_W'(k);
      end
      if (run_chips < (REF_W + SPAN_STEPS)'(slots ? REACQ_SLOT_RUN_CHIPS : REACQ_RUN_CHIPS) &&
          STEP_W'(k) <= step_max) begin
        reacq_step = STEP_W'(k);
      end
    end
  end

  // Take the threshold of the distinct symbols, 2^step times the symbols of a dwell
  always_comb begin
    symbols_log = '0;
    for (int k = 1; k < SLOTS_W; k++) begin
      if (per_dwell >= SLOTS_W'(1 << k)) symbols_log = SCALE_INDEX_W'(k);
    end
    scale_index = SCALE_INDEX_W'(step) + symbols_log;
    if (scale_index > SCALE_INDEX_W'(SCALES - 1)) scale_index = SCALE_INDEX_W'(SCALES - 1);
    reacq_index = SCALE_INDEX_W'(reacq_step) + symbols_log;
    if (reacq_index > SCALE_INDEX_W'(SCALES - 1)) reacq_index = SCALE_INDEX_W'(SCALES - 1);
  end

  // Scale the one-symbol threshold, then round up
  assign scale = slots_r ? SLOT_SCALE[scale_index_r] : SCALE[scale_index_r];
  assign reacq_scale = slots_r ? SLOT_SCALE[reacq_index_r] : SCALE[reacq_index_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r          <= '0;
      reacq_step_r    <= '0;
      scale_index_r   <= '0;
      reacq_index_r   <= '0;
      slots_r         <= 1'b0;
      base_r          <= '0;
      product_r       <= '0;
      reacq_product_r <= '0;
      thresh_r        <= '0;
      reacq_thresh_r  <= '0;
    end else begin
      step_r <= step;
      reacq_step_r <= reacq_step;
      scale_index_r <= scale_index;
      reacq_index_r <= reacq_index;
      slots_r <= slots;
      base_r <= i_thresh;
      product_r <= (scale_index_r < SCALE_INDEX_W'(2)) ? {base_r, SCALE_W'(0)} : base_r * scale;
      reacq_product_r <= (reacq_index_r < SCALE_INDEX_W'(2)) ? {base_r, SCALE_W'(0)} :
          base_r * reacq_scale;
      thresh_r <= product_r[THRESH_W+SCALE_W-1:SCALE_W] + THRESH_W'(product_r[SCALE_W-1:0] != '0);
      reacq_thresh_r <= reacq_product_r[THRESH_W+SCALE_W-1:SCALE_W] +
          THRESH_W'(reacq_product_r[SCALE_W-1:0] != '0);
    end
  end

  assign o_dwells = ACQ_DWELLS_W'(1) << step_r;
  assign o_thresh = thresh_r;
  assign o_reacq_dwells = ACQ_DWELLS_W'(1) << reacq_step_r;
  assign o_reacq_thresh = reacq_thresh_r;
  assign o_slots = slots_r;

`ifndef SYNTHESIS
  a_span_symbols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      o_dwells
  ) == 1 && o_dwells <= ACQ_DWELLS_W'(32))
  else $error("snf_dwell_span: %0d symbols in a path run", o_dwells);

  a_span_thresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      base_r
  ) |=> thresh_r <= $past(
      base_r
  ))
  else $error("snf_dwell_span: path threshold %0h above the one-symbol value", thresh_r);

  a_reacq_shorter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reacq_dwells <= o_dwells)
  else $error("snf_dwell_span: REACQ run of %0d dwells longer than a path run", o_reacq_dwells);
`endif

endmodule
