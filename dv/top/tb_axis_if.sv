// AXI4-Stream port

interface tb_axis_if
  import tb_top_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic [STREAM_BITS-1:0] tdata;
  logic [  KEEP_BITS-1:0] tkeep;
  logic                   tlast;
  logic                   tuser;
  logic                   tvalid;
  logic                   tready;
endinterface
