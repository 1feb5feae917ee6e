// Sunfish-DSSS one-read one-write RAM wrapper.
//
// i_we writes the bits of i_wdata whose i_wmask bit is set at i_waddr, and
// leaves the others; i_re reads i_raddr, and o_rdata shows that
// word the next cycle and holds it until the next read. A read and a write of
// the same address in one cycle are not allowed (an assertion fires): users
// bypass the write data themselves.
//
// Implementation, chosen from the shape:
//   - under SYNTHESIS, WIDTH 64 and DEPTH a multiple of 128: DEPTH/128 banks
//     of the ASAP7 macro fakeregfile_128x64, the read bank select registered.
//   - under SYNTHESIS, 64 x 64: the ASAP7 macro fakeregfile_64x64.
//   - any other shape of at most MaxFlopBits bits: a flop array.
//   - anything else: an elaboration error (no silent flops).
// The macro paths add a WIDTH-bit hold register so that o_rdata holds after a
// cycle without a read, as the flop array does. Without SYNTHESIS every shape
// is the same behavioural array: the platform ships no simulation model of its
// macros.

module snf_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic [        WIDTH-1:0] i_wmask,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int MaxFlopBits = 4096;
  localparam int BankDepth = 128;
  localparam bit UseBanks = (WIDTH == 64) && (DEPTH % BankDepth == 0);
  localparam bit UseRf64 = (WIDTH == 64) && (DEPTH == 64);

  // Shape checks: elaboration fails on a shape that has no implementation.
  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_param
    $error("snf_ram_1r1w: DEPTH must be >= 2 and WIDTH >= 1 (DEPTH=%0d, WIDTH=%0d)", DEPTH, WIDTH);
  end
  if (!UseBanks && !UseRf64 && DEPTH * WIDTH > MaxFlopBits) begin : g_bad_shape
    $error(
        "snf_ram_1r1w: %0dx%0d (%0d bits) has no ASAP7 macro shape and is over %0d bits for flops",
        DEPTH,
        WIDTH,
        DEPTH * WIDTH,
        MaxFlopBits
    );
  end

`ifdef SYNTHESIS
  if (UseBanks || UseRf64) begin : g_macro
    // fakeregfile_128x64 / fakeregfile_64x64 pins (LEF/Liberty): wclk, rclk,
    // wen_in, ren_in (active high), waddr_in, raddr_in, wdata_in[63:0],
    // wmask_in[63:0] (1 = write the bit), rdata_out[63:0], valid the cycle
    // after a read.
    localparam int AddrW = $clog2(DEPTH);
    localparam int MacroDepth = UseBanks ? BankDepth : 64;
    localparam int MacroAddrW = $clog2(MacroDepth);
    localparam int NumBanks = DEPTH / MacroDepth;
    localparam int BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;

    logic [NumBanks-1:0][WIDTH-1:0] bank_rdata;
    logic [   BankW-1:0]            wbank;
    logic [   BankW-1:0]            rbank;
    logic [   BankW-1:0]            rbank_q;
    logic                           rvalid_q;
    logic [   WIDTH-1:0]            mux_rdata;
    logic [   WIDTH-1:0]            hold_q;

    if (NumBanks > 1) begin : g_bank_sel
      assign wbank = i_waddr[AddrW-1:MacroAddrW];
      assign rbank = i_raddr[AddrW-1:MacroAddrW];
    end else begin : g_one_bank
      assign wbank = '0;
      assign rbank = '0;
    end

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      logic wen;
      logic ren;
      assign wen = i_we && (wbank == BankW'(b));
      assign ren = i_re && (rbank == BankW'(b));

      if (UseBanks) begin : g_rf128
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (wen),
            .waddr_in (i_waddr[MacroAddrW-1:0]),
            .wdata_in (i_wdata),
            .wmask_in (i_wmask),
            .rclk     (i_clk),
            .ren_in   (ren),
            .raddr_in (i_raddr[MacroAddrW-1:0]),
            .rdata_out(bank_rdata[b])
        );
      end else begin : g_rf64
        fakeregfile_64x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (wen),
            .waddr_in (i_waddr[MacroAddrW-1:0]),
            .wdata_in (i_wdata),
            .wmask_in (i_wmask),
            .rclk     (i_clk),
            .ren_in   (ren),
            .raddr_in (i_raddr[MacroAddrW-1:0]),
            .rdata_out(bank_rdata[b])
        );
      end
    end

    always_ff @(posedge i_clk) begin
      rvalid_q <= i_re;
      if (i_re) rbank_q <= rbank;
      hold_q <= o_rdata;
    end

    always_comb begin
      mux_rdata = '0;
      for (int b = 0; b < NumBanks; b++) begin
        if (rbank_q == BankW'(b)) mux_rdata = bank_rdata[b];
      end
    end

    assign o_rdata = rvalid_q ? mux_rdata : hold_q;
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= (i_wdata & i_wmask) | (mem[i_waddr] & ~i_wmask);
      if (i_re) o_rdata <= mem[i_raddr];
    end
  end
`else
  begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= (i_wdata & i_wmask) | (mem[i_waddr] & ~i_wmask);
      if (i_re) o_rdata <= mem[i_raddr];
    end
  end
`endif

`ifndef SYNTHESIS
  // The checks start on the third rising edge: the RAM has no reset, and
  // before the users' reset reaches their registers (first edge) the
  // enables and addresses are arbitrary. (A 2-state bit starts at 0.)
  bit [1:0] edges_q;
  bit       checks_on;
  always_ff @(posedge i_clk) if (!checks_on) edges_q <= edges_q + 2'd1;
  assign checks_on = (edges_q == 2'd2);

  // Usage checks.
  a_no_same_addr :
  assert property (@(posedge i_clk) disable iff (!checks_on) (i_we && i_re) |-> (i_waddr != i_raddr))
  else $error("snf_ram_1r1w: read and write of address %0d in one cycle", i_raddr);

  a_waddr_known :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_we |-> !$isunknown(i_waddr))
  else $error("snf_ram_1r1w: X on i_waddr while i_we");

  a_raddr_known :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_re |-> !$isunknown(i_raddr))
  else $error("snf_ram_1r1w: X on i_raddr while i_re");

  a_waddr_range :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_we |-> (32'(i_waddr) < DEPTH))
  else $error("snf_ram_1r1w: i_waddr %0d out of range (DEPTH=%0d)", i_waddr, DEPTH);

  a_raddr_range :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_re |-> (32'(i_raddr) < DEPTH))
  else $error("snf_ram_1r1w: i_raddr %0d out of range (DEPTH=%0d)", i_raddr, DEPTH);
`endif

endmodule
