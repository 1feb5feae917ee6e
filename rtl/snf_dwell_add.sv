// Sample index add in two halves

module snf_dwell_add
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Operands, held from i_low to i_high
    input logic               i_low,
    input logic               i_high,
    input logic [INDEX_W-1:0] i_a,
    input logic [INDEX_W-1:0] i_b,

    // Sum, valid from the cycle after i_high
    output logic [INDEX_W-1:0] o_sum
);

  localparam int HALF_W = INDEX_W / 2;

  logic [HALF_W-1:0] low_r;
  logic              carry_r;
  logic [HALF_W-1:0] high_r;

  // Add the low halves, then the high halves with the carry
  always_ff @(posedge i_clk) begin
    if (i_low) {carry_r, low_r} <= {1'b0, i_a[HALF_W-1:0]} + {1'b0, i_b[HALF_W-1:0]};
    if (i_high) high_r <= i_a[INDEX_W-1:HALF_W] + i_b[INDEX_W-1:HALF_W] + HALF_W'(carry_r);
  end

  assign o_sum = {high_r, low_r};

`ifndef SYNTHESIS
  a_low_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_high |-> $past(i_low) && !i_low)
  else $error("snf_dwell_add: high half without the low half in the cycle before");
`endif

endmodule
