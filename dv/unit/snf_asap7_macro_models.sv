// Simulation models of the ASAP7 RAM macros that the RAM wrappers instantiate
// under SYNTHESIS. Bench use only (never in rtl/snf.f): the platform ships
// LEF and Liberty for them but no usable simulation model. Pins are those of
// $FLOW_HOME/platforms/asap7/{lef,lib/NLDM}/<macro>.{lef,lib}; enables and
// write mask are active high. The output is unknown after a cycle without a
// read (X, which Verilator turns into random values with --x-assign unique),
// so a wrapper that relied on the macro holding its output would fail.

// Single port: read-before-write on a write cycle, as the platform's own
// behavioural sketch (verilog/fakeram7_256x256.v) does.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  logic [255:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      if (we_in) rd_out <= 'x;
      else rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end
endmodule

module snf_asap7_regfile_model #(
    parameter int DEPTH = 128
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [             63:0] wdata_in,
    input  logic [             63:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [             63:0] rdata_out
);
  logic [63:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= 'x;
  end
endmodule

module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);
  snf_asap7_regfile_model #(.DEPTH(128)) u_model (.*);
endmodule

module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);
  snf_asap7_regfile_model #(.DEPTH(64)) u_model (.*);
endmodule
