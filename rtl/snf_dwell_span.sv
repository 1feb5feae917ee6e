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
    output logic [    THRESH_W-1:0] o_thresh
);

  localparam int SPAN_STEPS = 6;
  localparam int STEP_W = $clog2(SPAN_STEPS);
  localparam int SCALE_W = 16;
  localparam int REF_W = SF_W + 1;

  // Threshold of 2^k symbols over that of one symbol, 0.16, rounded up, from 4 symbols on
  localparam logic [SCALE_W-1:0] SCALE[SPAN_STEPS] = '{
      16'd0,
      16'd0,
      16'd41324,
      16'd27635,
      16'd19712,
      16'd14993
  };

  logic [REF_W-1:0] chips;
  logic [REF_W-1:0] length;
  logic [STEP_W-1:0] step;
  logic [STEP_W-1:0] step_max;
  logic [STEP_W-1:0] step_r;
  logic [THRESH_W-1:0] base_r;
  logic [THRESH_W+SCALE_W-1:0] product_r;
  logic [THRESH_W-1:0] thresh_r;

  // Take the live reference length L = min(SF, M)
  assign chips  = REF_W'({i_segments, 6'd0});
  assign length = (REF_W'(i_sf) < chips) ? REF_W'(i_sf) : chips;

  // Double the symbols for every halving of L below 1,024 chips
  // Long windows take fewer symbols, so that a run stays within about 8,192 samples.
  always_comb begin
    step_max = STEP_W'(SPAN_STEPS - 1);
    for (int k = 1; k < SPAN_STEPS - 2; k++) begin
      if (i_window > (OFFSET_W + 1)'(256 << (k - 1))) step_max = STEP_W'(SPAN_STEPS - 1 - k);
    end
    step = '0;
    for (int k = 1; k < SPAN_STEPS; k++) begin
      if (length < (REF_W'(1024) >> (k - 1)) && STEP_W'(k) <= step_max) step = STEP_W'(k);
    end
  end

  // Scale the one-symbol threshold, then round up
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r    <= '0;
      base_r    <= '0;
      product_r <= '0;
      thresh_r  <= '0;
    end else begin
      step_r    <= step;
      base_r    <= i_thresh;
      product_r <= (step_r < STEP_W'(2)) ? {base_r, SCALE_W'(0)} : base_r * SCALE[step_r];
      thresh_r  <= product_r[THRESH_W+SCALE_W-1:SCALE_W] + THRESH_W'(product_r[SCALE_W-1:0] != '0);
    end
  end

  assign o_dwells = ACQ_DWELLS_W'(1) << step_r;
  assign o_thresh = thresh_r;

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
`endif

endmodule
