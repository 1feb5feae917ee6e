// Sunfish-DSSS single-port RAM wrapper.
//
// One access per cycle: i_en = 1 accesses i_addr this cycle, as a write when
// i_we = 1 and as a read otherwise. i_we is only meaningful with i_en (a
// write strobe without i_en is flagged by an assertion). o_rdata shows the
// word read one cycle after a read access and holds it until the next read
// (a write or an idle cycle does not change it). Write data is not bypassed.
//
// Implementation, chosen from the shape:
//   - 256 x 256 under SYNTHESIS: the ASAP7 macro fakeram7_256x256, plus a
//     WIDTH-bit hold register, because the macro's output is not held after
//     a write or an idle cycle.
//   - any shape of at most MaxFlopBits bits: a flop array.
//   - anything else: an elaboration error (no silent flops).
// Without SYNTHESIS the macro shape is the same behavioural array: the
// platform ships no simulation model of its macros.

module snf_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 256
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int MaxFlopBits = 4096;
  localparam bit UseMacro = (DEPTH == 256) && (WIDTH == 256);

  // Shape checks: elaboration fails on a shape that has no implementation.
  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_param
    $error("snf_ram_sp: DEPTH must be >= 2 and WIDTH >= 1 (DEPTH=%0d, WIDTH=%0d)", DEPTH, WIDTH);
  end
  if (!UseMacro && DEPTH * WIDTH > MaxFlopBits) begin : g_bad_shape
    $error(
        "snf_ram_sp: %0dx%0d (%0d bits) has no ASAP7 macro shape and is over %0d bits for flops",
        DEPTH,
        WIDTH,
        DEPTH * WIDTH,
        MaxFlopBits
    );
  end

`ifdef SYNTHESIS
  if (UseMacro) begin : g_macro
    // fakeram7_256x256 pins (LEF/Liberty): clk, ce_in, we_in (both active
    // high), addr_in[7:0], wd_in[255:0], rd_out[255:0]. rd_out is only valid
    // the cycle after a read.
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] hold_q;
    logic             rvalid_q;

    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_en & i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (macro_rdata)
    );

    always_ff @(posedge i_clk) begin
      rvalid_q <= i_en & ~i_we;
      hold_q   <= o_rdata;
    end

    assign o_rdata = rvalid_q ? macro_rdata : hold_q;
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem[i_addr] <= i_wdata;
        else o_rdata <= mem[i_addr];
      end
    end
  end
`else
  begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem[i_addr] <= i_wdata;
        else o_rdata <= mem[i_addr];
      end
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

  // Usage checks. The port does one access per cycle: a write strobe without
  // i_en would be dropped silently, so it is an error.
  a_we_needs_en :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_we |-> i_en)
  else $error("snf_ram_sp: i_we without i_en (one access per cycle, writes need i_en)");

  a_addr_known :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("snf_ram_sp: X on i_we/i_addr while i_en");

  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_en |-> (32'(i_addr) < DEPTH))
  else $error("snf_ram_sp: i_addr %0d out of range (DEPTH=%0d)", i_addr, DEPTH);
`endif

endmodule
