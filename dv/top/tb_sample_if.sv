// Sample port

interface tb_sample_if
  import tb_top_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                   valid;
  logic [SAMPLE_BITS-1:0] sample_i;
  logic [SAMPLE_BITS-1:0] sample_q;
endinterface
