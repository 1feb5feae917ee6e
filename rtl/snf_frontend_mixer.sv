// Frontend carrier de-rotation

module snf_frontend_mixer
  import snf_pkg::*;
#(
    parameter int TRIG_W = 16,
    parameter int OUT_W  = SAMPLE_W + 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  sample_t                  i_sample,
    input  logic signed [TRIG_W-1:0] i_cos,
    input  logic signed [TRIG_W-1:0] i_sin,
    output logic                     o_valid,
    output logic signed [ OUT_W-1:0] o_re,
    output logic signed [ OUT_W-1:0] o_im
);

  localparam int PROD_W = SAMPLE_W + TRIG_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int SHIFT = TRIG_W - 1;
  localparam logic signed [SUM_W-1:0] HALF_LSB = SUM_W'(1) <<< (SHIFT - 1);

  logic                     prod_valid_r;
  logic                     sum_valid_r;
  logic                     out_valid_r;
  logic signed [PROD_W-1:0] re_cos_r;
  logic signed [PROD_W-1:0] im_sin_r;
  logic signed [PROD_W-1:0] im_cos_r;
  logic signed [PROD_W-1:0] re_sin_r;
  logic signed [ SUM_W-1:0] sum_re_r;
  logic signed [ SUM_W-1:0] sum_im_r;
  logic signed [ SUM_W-1:0] round_re;
  logic signed [ SUM_W-1:0] round_im;
  logic signed [ OUT_W-1:0] out_re_r;
  logic signed [ OUT_W-1:0] out_im_r;

  // Multiply by e^(-j theta)
  always_ff @(posedge i_clk) begin
    re_cos_r <= i_sample.re * i_cos;
    im_sin_r <= i_sample.im * i_sin;
    im_cos_r <= i_sample.im * i_cos;
    re_sin_r <= i_sample.re * i_sin;
  end

  // Combine the products
  always_ff @(posedge i_clk) begin
    sum_re_r <= SUM_W'(re_cos_r) + SUM_W'(im_sin_r);
    sum_im_r <= SUM_W'(im_cos_r) - SUM_W'(re_sin_r);
  end

  // Round back to sample scale
  assign round_re = (sum_re_r + HALF_LSB) >>> SHIFT;
  assign round_im = (sum_im_r + HALF_LSB) >>> SHIFT;

  always_ff @(posedge i_clk) begin
    out_re_r <= round_re[OUT_W-1:0];
    out_im_r <= round_im[OUT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
      sum_valid_r  <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      prod_valid_r <= i_valid;
      sum_valid_r  <= prod_valid_r;
      out_valid_r  <= sum_valid_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_re = out_re_r;
  assign o_im = out_im_r;

`ifndef SYNTHESIS
  // The rotated sample never needs more than OUT_W bits
  a_out_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sum_valid_r |-> round_re == SUM_W'(signed'(round_re[OUT_W-1:0])) && round_im == SUM_W'(signed'(round_im[OUT_W-1:0])));
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
`endif

endmodule
