// Gate-level reset and register test

`timescale 1ns / 1ps

module tb_netlist;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 32;
  localparam int APB_TIMEOUT = 16;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_UNMAPPED = 12'hFFC;
  localparam logic [31:0] SNF_ID = 32'h534E_4601;
  localparam logic [31:0] IRQ_ENABLE_VALUE = 32'h0000_00A5;

  logic        clk;
  logic        rst_n;
  logic        sample_valid;
  logic [11:0] sample_i;
  logic [11:0] sample_q;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic        tuser;
  logic        tvalid;
  logic        tready;
  logic        irq;

  snf_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sample_valid(sample_valid),
      .i_sample_i    (sample_i),
      .i_sample_q    (sample_q),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_tdata       (tdata),
      .o_tkeep       (tkeep),
      .o_tlast       (tlast),
      .o_tuser       (tuser),
      .o_tvalid      (tvalid),
      .i_tready      (tready),
      .o_irq         (irq)
  );

  int checks = 0;
  int errors = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  // Check every control output is 0 or 1
  // The reduction is X when any bit is X or Z. Icarus's $isunknown is not used
  // on purpose, because it reported known vectors as unknown here.
  task automatic check_controls(input string when);
    check((^{pready, pslverr, tvalid, tlast, tuser, irq}) !== 1'bx, $sformatf(
          "%s: control outputs pready %b pslverr %b tvalid %b tlast %b tuser %b irq %b",
          when,
          pready,
          pslverr,
          tvalid,
          tlast,
          tuser,
          irq
          ));
  endtask

  // Run one APB access and return its data and error response
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic error);
    int waited;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    @(posedge clk);
    while (pready !== 1'b1 && waited < APB_TIMEOUT) begin
      waited++;
      @(posedge clk);
    end
    check(pready === 1'b1, $sformatf(
          "APB access to 0x%03h: no PREADY in %0d cycles", addr, APB_TIMEOUT));
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  logic [31:0] rdata;
  logic        error;

  initial begin
    // Drive known inputs, leave the design in X
    rst_n        = 1'b0;
    sample_valid = 1'b0;
    sample_i     = '0;
    sample_q     = '0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    pprot        = '0;
    tready       = 1'b1;

    // Reset from X
    $display("netlist: reset for %0d cycles from an unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #1 check_controls("in reset");
    check(pready === 1'b0, "PREADY high in reset");
    @(negedge clk);
    rst_n = 1'b1;

    // Idle after reset
    $display("netlist: %0d idle cycles after reset", IDLE_CYCLES);
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      #1 check_controls("after reset");
      check(tvalid === 1'b0 && irq === 1'b0, "stream or interrupt active while idle");
    end

    // Registers
    $display("netlist: APB accesses");
    apb(1'b0, REG_ID, '0, rdata, error);
    check(rdata === SNF_ID && error === 1'b0, $sformatf("ID reads 0x%08h, error %b", rdata, error));
    apb(1'b1, REG_IRQ_ENABLE, IRQ_ENABLE_VALUE, rdata, error);
    check(error === 1'b0, "IRQ_ENABLE write answered with PSLVERR");
    apb(1'b0, REG_IRQ_ENABLE, '0, rdata, error);
    check(rdata === IRQ_ENABLE_VALUE && error === 1'b0, $sformatf(
          "IRQ_ENABLE reads 0x%08h, error %b", rdata, error));
    apb(1'b0, REG_IRQ_STATUS, '0, rdata, error);
    check(rdata === 32'h0 && error === 1'b0, $sformatf(
          "IRQ_STATUS reads 0x%08h after reset, error %b", rdata, error));
    apb(1'b0, REG_UNMAPPED, '0, rdata, error);
    check(error === 1'b1, "unmapped address answered without PSLVERR");
    apb(1'b1, REG_ID, 32'h1234_5678, rdata, error);
    check(error === 1'b1, "write to read-only ID answered without PSLVERR");

    repeat (4) begin
      @(posedge clk);
      #1 check_controls("after the accesses");
    end

    $display("netlist: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
