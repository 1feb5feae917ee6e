// Acquisition matched filter

module snf_acq_filter
  import snf_pkg::*;
#(
    parameter  int TAG_W     = 16,
    localparam int QUANT_W   = 4,
    localparam int SEGMENT_W = 11,
    localparam int FILL_W    = $clog2(2 * ACQ_CHIPS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Delay line input
    input logic          i_shift,
    input sample_t       i_sample,
    input logic    [3:0] i_in_shift,

    // Samples shifted in since reset, up to the length of the delay line
    output logic [FILL_W-1:0] o_fill,

    // Evaluation request
    input logic                 i_eval,
    input logic                 i_lag,
    input logic [    TAG_W-1:0] i_tag,
    input logic [ACQ_CHIPS-1:0] i_weight,
    input logic [ACQ_CHIPS-1:0] i_mask,
    input logic [          4:0] i_segments,

    // Segment sums P_s
    output logic                        o_valid,
    output logic        [    TAG_W-1:0] o_tag,
    output logic signed [SEGMENT_W-1:0] o_segment_re[ACQ_SEGMENTS],
    output logic signed [SEGMENT_W-1:0] o_segment_im[ACQ_SEGMENTS]
);

  localparam int DELAY = 2 * ACQ_CHIPS;
  localparam int STAGES = 4;
  localparam int QUADS = ACQ_SEGMENT_CHIPS / 4;
  localparam int SIXTEENS = ACQ_SEGMENT_CHIPS / 16;
  localparam int QUAD_W = QUANT_W + 2;
  localparam int SIXTEEN_W = QUANT_W + 4;
  localparam int SUM_W = QUANT_W + 6;
  localparam int SEGMENT_INDEX_W = 4;
  localparam logic signed [QUANT_W-1:0] QUANT_MAX = QUANT_W'(7);

  typedef struct packed {
    logic signed [QUANT_W-1:0] re;
    logic signed [QUANT_W-1:0] im;
  } quant_t;

  // Round and saturate one rail to +/-7
  function automatic logic signed [QUANT_W-1:0] requantize(input logic signed [SAMPLE_W-1:0] x,
                                                           input logic [3:0] shift);
    logic signed [SAMPLE_W:0] biased;
    logic signed [SAMPLE_W:0] scaled;
    biased = (shift == 4'd0) ? (SAMPLE_W + 1)'(x) :
        (SAMPLE_W + 1)'(x) + ((SAMPLE_W + 1)'(1) <<< (shift - 4'd1));
    scaled = biased >>> shift;
    if (scaled > (SAMPLE_W + 1)'(QUANT_MAX)) return QUANT_MAX;
    if (scaled < -(SAMPLE_W + 1)'(QUANT_MAX)) return -QUANT_MAX;
    return QUANT_W'(scaled);
  endfunction

  // Weight one sample by a reference chip
  function automatic logic signed [QUANT_W-1:0] weigh(input logic signed [QUANT_W-1:0] x,
                                                      input logic chip, input logic live);
    if (!live) return '0;
    return chip ? -x : x;
  endfunction

  quant_t line_r[DELAY];
  quant_t newest;

  logic [STAGES-1:0] valid_r;
  logic [TAG_W-1:0] tag_r[STAGES];

  // Requantize and shift the delay line, newest sample at position 0
  assign newest.re = requantize(i_sample.re, i_in_shift);
  assign newest.im = requantize(i_sample.im, i_in_shift);

  always_ff @(posedge i_clk) begin
    if (i_shift) begin
      line_r[0] <= newest;
      for (int p = 1; p < DELAY; p++) line_r[p] <= line_r[p-1];
    end
  end

  // Count the fresh samples. The delay line has no reset, so after a reset its older taps still
  // hold samples from before it until they are shifted out.
  logic [FILL_W-1:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_r <= '0;
    else if (i_shift && (fill_r != FILL_W'(DELAY))) fill_r <= fill_r + FILL_W'(1);
  end

  assign o_fill = fill_r;

  // Control pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[STAGES-2:0], i_eval};
  end

  always_ff @(posedge i_clk) begin
    if (i_eval) tag_r[0] <= i_tag;
    for (int s = 1; s < STAGES; s++) if (valid_r[s-1]) tag_r[s] <= tag_r[s-1];
  end

  // Segment adder trees, chip slot t on delay position 2t (or 2t+1 one sample late)
  logic signed [SUM_W-1:0] sum_re_r[ACQ_SEGMENTS];
  logic signed [SUM_W-1:0] sum_im_r[ACQ_SEGMENTS];

  for (genvar g = 0; g < ACQ_SEGMENTS; g++) begin : g_segment
    logic signed [   QUAD_W-1:0] quad_re     [   QUADS];
    logic signed [   QUAD_W-1:0] quad_im     [   QUADS];
    logic signed [   QUAD_W-1:0] quad_re_r   [   QUADS];
    logic signed [   QUAD_W-1:0] quad_im_r   [   QUADS];
    logic signed [SIXTEEN_W-1:0] sixteen_re  [SIXTEENS];
    logic signed [SIXTEEN_W-1:0] sixteen_im  [SIXTEENS];
    logic signed [SIXTEEN_W-1:0] sixteen_re_r[SIXTEENS];
    logic signed [SIXTEEN_W-1:0] sixteen_im_r[SIXTEENS];

    // Weigh taps and add groups of four
    always_comb begin
      for (int u = 0; u < QUADS; u++) begin
        quad_re[u] = '0;
        quad_im[u] = '0;
        for (int k = 0; k < 4; k++) begin
          quad_re[u] += QUAD_W'(weigh(
              line_r[2*(ACQ_SEGMENT_CHIPS*g+4*u+k)+int'(i_lag)].re,
              i_weight[ACQ_SEGMENT_CHIPS*g+4*u+k],
              i_mask[ACQ_SEGMENT_CHIPS*g+4*u+k]
          ));
          quad_im[u] += QUAD_W'(weigh(
              line_r[2*(ACQ_SEGMENT_CHIPS*g+4*u+k)+int'(i_lag)].im,
              i_weight[ACQ_SEGMENT_CHIPS*g+4*u+k],
              i_mask[ACQ_SEGMENT_CHIPS*g+4*u+k]
          ));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_eval) begin
        quad_re_r <= quad_re;
        quad_im_r <= quad_im;
      end
    end

    // Add groups of sixteen
    always_comb begin
      for (int u = 0; u < SIXTEENS; u++) begin
        sixteen_re[u] = '0;
        sixteen_im[u] = '0;
        for (int k = 0; k < 4; k++) begin
          sixteen_re[u] += SIXTEEN_W'(quad_re_r[4*u+k]);
          sixteen_im[u] += SIXTEEN_W'(quad_im_r[4*u+k]);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[0]) begin
        sixteen_re_r <= sixteen_re;
        sixteen_im_r <= sixteen_im;
      end
    end

    // Add the segment
    always_ff @(posedge i_clk) begin
      if (valid_r[1]) begin
        sum_re_r[g] <= SUM_W'(sixteen_re_r[0]) + SUM_W'(sixteen_re_r[1]) +
            SUM_W'(sixteen_re_r[2]) + SUM_W'(sixteen_re_r[3]);
        sum_im_r[g] <= SUM_W'(sixteen_im_r[0]) + SUM_W'(sixteen_im_r[1]) +
            SUM_W'(sixteen_im_r[2]) + SUM_W'(sixteen_im_r[3]);
      end
    end
  end

  // Order segments by chip index, P_s = G[S-1-s] and zero past the filter length
  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      for (int s = 0; s < ACQ_SEGMENTS; s++) begin
        if (5'(s) < i_segments) begin
          o_segment_re[s] <= SEGMENT_W'(sum_re_r[SEGMENT_INDEX_W'(i_segments-5'(s+1))]);
          o_segment_im[s] <= SEGMENT_W'(sum_im_r[SEGMENT_INDEX_W'(i_segments-5'(s+1))]);
        end else begin
          o_segment_re[s] <= '0;
          o_segment_im[s] <= '0;
        end
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_tag   = tag_r[STAGES-1];

`ifndef SYNTHESIS
  a_segments_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_eval |-> (i_segments >= 5'd1) && (i_segments <= 5'(ACQ_SEGMENTS)))
  else $error("snf_acq_filter: acq_segments %0d outside 1..16", i_segments);

  a_in_shift_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shift |-> (i_in_shift <= 4'd11))
  else $error("snf_acq_filter: acq_in_shift %0d above 11", i_in_shift);

  a_reference_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eval |-> !$isunknown(i_lag))
  else $error("snf_acq_filter: X on the evaluation lag");
`endif

endmodule
