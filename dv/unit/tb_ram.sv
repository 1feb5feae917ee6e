// Self-checking bench of the RAM wrappers snf_ram_sp and snf_ram_1r1w.
//
// Random writes, reads and idle cycles against a reference array, at the
// shapes 256x256 and 100x32 single-port and 1024x64, 128x64, 64x64 and 24x20
// 1R1W, half the 1R1W writes under a random bit mask. Every address is
// written once first, so every read has a known answer; o_rdata is checked
// every cycle after the first read (read data the cycle after a read, held
// otherwise). Prints TEST PASSED only if every checker ran checks and none
// failed.
//
// Plusargs: +seed=<n> (shown; the random seed itself is +verilator+seed+<n>),
// +ops=<n> random operations per shape (default 4000).

module tb_ram_sp_check #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 256
) (
    input  logic        clk,
    input  int unsigned num_ops,
    output logic        done,
    output int unsigned checks,
    output int unsigned errors
);
  localparam int AW = $clog2(DEPTH);

  logic             en;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  snf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  logic [WIDTH-1:0] ref_mem    [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               exp_valid;
  logic [   AW-1:0] last_waddr;

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH+31:0] w;
    for (int i = 0; i < WIDTH; i += 32) w[i+:32] = $urandom();
    return w[WIDTH-1:0];
  endfunction

  function automatic logic [AW-1:0] rand_addr();
    int unsigned r = $urandom_range(99);
    if (r < 20) return last_waddr;  // read back a fresh write
    if (r < 25) return AW'(DEPTH - 1);
    if (r < 30) return '0;
    return AW'($urandom_range(DEPTH - 1));
  endfunction

  // Called on the falling edge: o_rdata shows the reads sampled on the last
  // rising edge.
  task automatic check();
    if (!exp_valid) return;
    checks++;
    if (rdata !== expected) begin
      errors++;
      if (errors <= 10)
        $display("[%0t] sp %0dx%0d: o_rdata %h, expected %h", $time, DEPTH, WIDTH, rdata, expected);
    end
  endtask

  initial begin
    done = 1'b0;
    checks = 0;
    errors = 0;
    exp_valid = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    last_waddr = '0;
    // Fill: every word gets a known value.
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = AW'(a);
      wdata = rand_word();
      ref_mem[a] = wdata;
    end
    for (int unsigned n = 0; n < num_ops; n++) begin
      @(negedge clk);
      check();
      addr  = rand_addr();
      wdata = rand_word();
      case ($urandom_range(
          2
      ))
        0: begin  // read
          en = 1'b1;
          we = 1'b0;
          expected = ref_mem[addr];
          exp_valid = 1'b1;
        end
        1: begin  // write: o_rdata must hold
          en = 1'b1;
          we = 1'b1;
          ref_mem[addr] = wdata;
          last_waddr = addr;
        end
        default: begin  // idle: o_rdata must hold
          en = 1'b0;
          we = 1'b0;
        end
      endcase
    end
    @(negedge clk);
    check();
    en = 1'b0;
    we = 1'b0;
    @(negedge clk);
    check();
    done = 1'b1;
  end
endmodule

module tb_ram_1r1w_check #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic        clk,
    input  int unsigned num_ops,
    output logic        done,
    output int unsigned checks,
    output int unsigned errors
);
  localparam int AW = $clog2(DEPTH);

  logic             we;
  logic             re;
  logic [   AW-1:0] waddr;
  logic [   AW-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] wmask;
  logic [WIDTH-1:0] rdata;

  snf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_wmask(wmask),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  logic [WIDTH-1:0] ref_mem    [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               exp_valid;
  logic [   AW-1:0] last_waddr;

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH+31:0] w;
    for (int i = 0; i < WIDTH; i += 32) w[i+:32] = $urandom();
    return w[WIDTH-1:0];
  endfunction

  function automatic logic [AW-1:0] rand_addr();
    int unsigned r = $urandom_range(99);
    if (r < 20) return last_waddr;  // read back a fresh write
    if (r < 25) return AW'(DEPTH - 1);
    if (r < 30) return '0;
    return AW'($urandom_range(DEPTH - 1));
  endfunction

  task automatic check();
    if (!exp_valid) return;
    checks++;
    if (rdata !== expected) begin
      errors++;
      if (errors <= 10)
        $display(
            "[%0t] 1r1w %0dx%0d: o_rdata %h, expected %h", $time, DEPTH, WIDTH, rdata, expected
        );
    end
  endtask

  initial begin
    done = 1'b0;
    checks = 0;
    errors = 0;
    exp_valid = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '1;
    last_waddr = '0;
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = AW'(a);
      wdata = rand_word();
      ref_mem[a] = wdata;
    end
    for (int unsigned n = 0; n < num_ops; n++) begin
      @(negedge clk);
      check();
      we = 1'($urandom_range(1));
      re = 1'($urandom_range(1));
      raddr = rand_addr();  // before waddr: may be the previous write's address
      waddr = AW'($urandom_range(DEPTH - 1));
      wdata = rand_word();
      // Half the writes change only some bits
      wmask = ($urandom_range(1) == 0) ? '1 : rand_word();
      // Same-address read and write is not allowed: move the write.
      if (we && re && waddr == raddr) waddr = AW'((int'(raddr) + 1) % DEPTH);
      if (re) begin
        expected  = ref_mem[raddr];
        exp_valid = 1'b1;
      end
      if (we) begin
        ref_mem[waddr] = (wdata & wmask) | (ref_mem[waddr] & ~wmask);
        last_waddr = waddr;
      end
    end
    @(negedge clk);
    check();
    we = 1'b0;
    re = 1'b0;
    @(negedge clk);
    check();
    done = 1'b1;
  end
endmodule

module tb_ram;
  localparam int NumCheckers = 6;
  localparam int unsigned WatchdogCycles = 200_000;

  logic                          clk;
  logic        [NumCheckers-1:0] done;
  int unsigned                   checks         [NumCheckers];
  int unsigned                   errors         [NumCheckers];
  int unsigned                   num_ops = 4000;
  int unsigned                   cycles;

  initial begin
    clk = 1'b0;
    cycles = 0;
    forever #5 clk = ~clk;
  end

  tb_ram_sp_check #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_sp_256x256 (
      .clk,
      .num_ops,
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );
  tb_ram_sp_check #(
      .DEPTH(100),
      .WIDTH(32)
  ) u_sp_100x32 (
      .clk,
      .num_ops,
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );
  tb_ram_1r1w_check #(
      .DEPTH(1024),
      .WIDTH(64)
  ) u_1r1w_1024x64 (
      .clk,
      .num_ops,
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );
  tb_ram_1r1w_check #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_1r1w_128x64 (
      .clk,
      .num_ops,
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );
  tb_ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_1r1w_64x64 (
      .clk,
      .num_ops,
      .done  (done[4]),
      .checks(checks[4]),
      .errors(errors[4])
  );
  tb_ram_1r1w_check #(
      .DEPTH(24),
      .WIDTH(20)
  ) u_1r1w_24x20 (
      .clk,
      .num_ops,
      .done  (done[5]),
      .checks(checks[5]),
      .errors(errors[5])
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("TEST FAILED: watchdog, not done after %0d cycles (done=%b)", cycles, done);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int unsigned seed;
    int unsigned total_checks;
    int unsigned total_errors;
    bit ok;
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    void'($value$plusargs("ops=%d", num_ops));
    $display("tb_ram: seed %0d, %0d random operations per shape", seed, num_ops);
    wait (&done);
    total_checks = 0;
    total_errors = 0;
    ok = (num_ops > 0);
    for (int i = 0; i < NumCheckers; i++) begin
      $display("tb_ram: checker %0d: %0d checks, %0d errors", i, checks[i], errors[i]);
      total_checks += checks[i];
      total_errors += errors[i];
      if (checks[i] == 0 || errors[i] != 0) ok = 1'b0;
    end
    $display("tb_ram: %0d checks, %0d errors in %0d cycles", total_checks, total_errors, cycles);
    if (ok) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors, %0d checks", total_errors, total_checks);
      $fatal(1, "tb_ram failed");
    end
  end
endmodule
