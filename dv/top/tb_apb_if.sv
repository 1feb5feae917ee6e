// APB4 bus

interface tb_apb_if
  import tb_top_pkg::*;
(
    input logic clk
);
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [APB_ADDR_BITS-1:0] paddr;
  logic [APB_DATA_BITS-1:0] pwdata;
  logic [              3:0] pstrb;
  logic [              2:0] pprot;
  logic [APB_DATA_BITS-1:0] prdata;
  logic                     pready;
  logic                     pslverr;
endinterface
