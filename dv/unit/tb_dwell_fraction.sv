// Carrier fraction unit testbench

module tb_dwell_fraction;
  import snf_pkg::*;

  localparam int FRACTION_BITS = 7;
  localparam int HALF_BIN = 1 << (FRACTION_BITS - 1);
  localparam int LATENCY_LIMIT = 40;
  localparam int LATENCY = 12;
  localparam int LATENCY_SHORT = 9;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int ENERGY_MAX = (1 << ACQ_CELL_W) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic [ACQ_CELL_W-1:0] below = '0;
  logic [ACQ_CELL_W-1:0] peak = '0;
  logic [ACQ_CELL_W-1:0] above = '0;
  logic done;
  logic signed [FRACTION_BITS:0] fraction;

  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  int vectors = 20000;
  int seed = 1;
  string dir = "";
  int fd;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  snf_dwell_fraction u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (start),
      .i_below   (below),
      .i_peak    (peak),
      .i_above   (above),
      .o_done    (done),
      .o_fraction(fraction)
  );

  function automatic void check(input bit ok, input string text);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("ERROR: %s", text);
    end
  endfunction

  // Floor of the square root
  function automatic longint root_of(input longint x);
    longint r = 0;
    while ((r + 1) * (r + 1) <= x) r++;
    return r;
  endfunction

  // A cell with no parabola or a quotient of half a bin or more skips the divide
  function automatic bit short_cell(input int b, input int p, input int a);
    longint m_below = root_of(256 * longint'(b));
    longint m_peak = root_of(256 * longint'(p));
    longint m_above = root_of(256 * longint'(a));
    longint size = (m_above > m_below) ? m_above - m_below : m_below - m_above;
    longint den = 2 * (2 * m_peak - m_above - m_below);
    return size == 0 || den <= 0 || 2 * size >= den;
  endfunction

  // Run one estimate and log it for the model
  task automatic run(input int b, input int p, input int a);
    int waited = 0;
    int latency;
    @(negedge clk);
    below = ACQ_CELL_W'(b);
    peak  = ACQ_CELL_W'(p);
    above = ACQ_CELL_W'(a);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!done && waited < LATENCY_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(done, $sformatf("no result within %0d cycles for %0d %0d %0d", LATENCY_LIMIT, b, p, a));
    latency = short_cell(b, p, a) ? LATENCY_SHORT : LATENCY;
    check(waited + 1 == latency, $sformatf(
          "result %0d cycles after the start for %0d %0d %0d, expected %0d",
          waited + 1,
          b,
          p,
          a,
          latency
          ));
    check(fraction <= HALF_BIN && fraction >= -HALF_BIN, $sformatf(
          "fraction %0d beyond half a bin", fraction));
    // Check the sign against the larger neighbour
    if (p >= a && p >= b && a != b && fraction != 0) begin
      check((fraction > 0) == (a > b), $sformatf(
            "fraction %0d points away from the larger side", fraction));
    end
    $fdisplay(fd, "%0d %0d %0d %0d", b, p, a, fraction);
  endtask

  // Draw a cell whose peak is the largest of the three, or any three energies
  function automatic int draw(input int limit);
    return $urandom_range(limit, 0);
  endfunction

  initial begin
    void'($value$plusargs("vectors=%d", vectors));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("dir=%s", dir));
    void'($urandom(seed));
    fd = $fopen({dir, "fraction_rtl.txt"}, "w");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %sfraction_rtl.txt", dir);
      $finish;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    $display("tb_dwell_fraction: corner cases");
    run(0, 0, 0);
    run(ENERGY_MAX, ENERGY_MAX, ENERGY_MAX);
    run(ENERGY_MAX, ENERGY_MAX, 0);
    run(0, ENERGY_MAX, ENERGY_MAX);
    run(0, ENERGY_MAX, 0);
    run(1, 1, 0);
    run(0, 1, 1);
    run(1000, 500, 0);
    run(0, 500, 1000);
    run(ENERGY_MAX, 1, ENERGY_MAX);
    run(100, 100, 99);
    run(99, 100, 100);

    $display("tb_dwell_fraction: %0d random cells", vectors);
    for (int v = 0; v < vectors; v++) begin
      int p = draw(ENERGY_MAX);
      case (v % 4)
        0: run(draw(p), p, draw(p));
        1: run(draw(ENERGY_MAX), draw(ENERGY_MAX), draw(ENERGY_MAX));
        2: run(p - draw(p / 16 + 1) < 0 ? 0 : p - draw(p / 16 + 1), p, p);
        default: begin
          int quiet = draw(300);
          run(draw(quiet), quiet, draw(quiet));
        end
      endcase
      if (v % 5000 == 4999) $display("tb_dwell_fraction: %0d cells", v + 1);
    end

    $fclose(fd);
    $display("tb_dwell_fraction: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
