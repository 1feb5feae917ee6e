// Code jump progress

module snf_code_jump_props
  import snf_pkg::*;
#(
    parameter int JUMP_CYCLES = 99
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_start,
    input logic       i_abort,
    input logic       o_busy,
    input logic [6:0] count
);

  // Count busy cycles since the start
  logic [7:0] elapsed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start || !o_busy) elapsed_r <= '0;
    else elapsed_r <= elapsed_r + 8'd1;
  end

`ifdef FORMAL
  // Start in reset
  logic init = 1'b1;

  always_ff @(posedge i_clk) init <= 1'b0;

  always_comb if (init) assume (!i_rst_n);

  // Busy for at most JUMP_CYCLES cycles, so ready returns
  f_jump_bound :
  assert property (@(posedge i_clk) !(i_rst_n && o_busy && elapsed_r >= 8'(JUMP_CYCLES)));

  // Step counter follows the elapsed time
  f_count_tracks :
  assert property (@(posedge i_clk) !(i_rst_n && o_busy && 8'(count) != elapsed_r));
`else
  a_jump_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> elapsed_r < 8'(JUMP_CYCLES))
  else $error("snf_code_jump_props: jump busy for %0d cycles", elapsed_r + 1);

  a_count_tracks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> 8'(count) == elapsed_r)
  else $error("snf_code_jump_props: step %0d after %0d cycles", count, elapsed_r);
`endif

endmodule

bind snf_code_jump snf_code_jump_props u_props (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_start),
    .i_abort(i_abort),
    .o_busy (o_busy),
    .count  (count_r)
);
