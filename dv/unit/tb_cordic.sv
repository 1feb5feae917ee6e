// CORDIC unit bench

// Bench code samples and drives on clock edges with blocking assignments and
// does its bookkeeping in plain int arithmetic.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

module tb_cordic;
  import snf_pkg::*;

  localparam int LATENCY = 14;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam real TWO_PI = 6.283185307179586;
  localparam real CORDIC_GAIN = 1.6467602581210656;
  localparam real CHECK_RADIUS = 2048.0;
  localparam real MAX_PHASE_ERROR = 2.0;
  localparam real MAX_GAIN_ERROR = 0.005;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                       in_valid;
  logic signed [CORDIC_W-1:0] in_re;
  logic signed [CORDIC_W-1:0] in_im;
  logic        [        31:0] in_tag;
  logic                       out_valid;
  logic        [CORDIC_W-1:0] out_mag;
  logic        [ ANGLE_W-1:0] out_phase;
  logic        [        31:0] out_tag;

  snf_cordic #(
      .TAG_W(32)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_re   (in_re),
      .i_im   (in_im),
      .i_tag  (in_tag),
      .o_valid(out_valid),
      .o_mag  (out_mag),
      .o_phase(out_phase),
      .o_tag  (out_tag)
  );

  // Vectors in flight
  typedef struct {
    int re;
    int im;
    int tag;
    longint cycle;
  } vector_t;

  vector_t pending[$];
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  int results = 0;
  int checked_phase = 0;
  real worst_phase = 0.0;
  int file;
  string dir;
  int unsigned seed;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("tb_cordic: ERROR %s", msg);
  endfunction

  // Check every result as it leaves the pipeline
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      vector_t v;
      real radius;
      real expected;
      real difference;
      real gain;
      if (pending.size() == 0) begin
        fail($sformatf("result with no vector in flight (tag %0d)", out_tag));
      end else begin
        v = pending.pop_front();
        results++;
        $fwrite(file, "cordic %0d %0d %0d %0d\n", v.re, v.im, out_mag, out_phase);
        checks++;
        if (out_tag != v.tag || cycle != v.cycle + longint'(LATENCY)) begin
          fail($sformatf(
               "vector %0d came out as tag %0d after %0d cycles", v.tag, out_tag, cycle - v.cycle));
        end
        radius = $sqrt(real'(v.re) * real'(v.re) + real'(v.im) * real'(v.im));
        if (radius >= CHECK_RADIUS) begin
          expected   = $atan2(real'(v.im), real'(v.re)) * 4096.0 / TWO_PI;
          difference = real'(out_phase) - expected;
          while (difference > 2048.0) difference -= 4096.0;
          while (difference < -2048.0) difference += 4096.0;
          if (difference < 0.0) difference = -difference;
          if (difference > worst_phase) worst_phase = difference;
          gain = real'(out_mag) / (radius * CORDIC_GAIN / 2.0) - 1.0;
          if (gain < 0.0) gain = -gain;
          checks += 2;
          checked_phase++;
          if (difference >= MAX_PHASE_ERROR) begin
            fail($sformatf("(%0d, %0d): phase %0d, atan2 gives %f", v.re, v.im, out_phase, expected
                 ));
          end
          if (gain > MAX_GAIN_ERROR) begin
            fail($sformatf(
                 "(%0d, %0d): magnitude %0d, expected %f",
                 v.re,
                 v.im,
                 out_mag,
                 radius * CORDIC_GAIN / 2.0
                 ));
          end
        end
      end
    end
  end

  // Drive one vector
  int next_tag = 0;
  task automatic send(int re, int im);
    vector_t v;
    @(negedge clk);
    in_valid = 1'b1;
    in_re = CORDIC_W'(re);
    in_im = CORDIC_W'(im);
    in_tag = next_tag;
    v.re = re;
    v.im = im;
    v.tag = next_tag;
    v.cycle = cycle;
    pending.push_back(v);
    next_tag++;
    if ($urandom_range(3) == 0) begin
      @(negedge clk);
      in_valid = 1'b0;
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  function automatic int clamp16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("dir=%s", dir)) dir = "./";
    if (!$value$plusargs("count=%d", count)) count = 20000;
    file = $fopen({dir, "cordic.txt"}, "w");
    if (file == 0) begin
      $display("TEST FAILED: cannot open %scordic.txt", dir);
      $fatal(1, "file");
    end
    $display("tb_cordic: seed %0d, %0d random vectors, results in %scordic.txt", seed, count, dir);
    in_valid = 1'b0;
    in_re = '0;
    in_im = '0;
    in_tag = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Apply corner vectors
    $display("tb_cordic: corner vectors");
    send(0, 0);
    send(-32768, 0);
    send(0, -32768);
    send(-32768, -32768);
    send(-32768, 32767);
    send(32767, -32768);
    send(32767, 32767);
    send(32767, 0);
    send(0, 32767);
    send(-32767, 0);
    send(1, 0);
    send(-1, 0);
    send(0, 1);
    send(0, -1);
    send(-1, -1);
    send(-1, 1);
    send(1, -1);
    for (int scale = 1; scale <= 32767; scale = scale * 4 + 3) begin
      send(scale, 0);
      send(-scale, 0);
      send(0, scale);
      send(0, -scale);
      send(scale, scale);
      send(-scale, scale);
      send(-scale, -scale);
      send(scale, -scale);
    end

    // Visit all octants on both sides of each boundary
    for (int octant = 0; octant < 8; octant++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        real angle;
        angle = TWO_PI * (real'(octant) / 8.0) + real'(offset) * 0.01;
        send(clamp16(int'(30000.0 * $cos(angle))), clamp16(int'(30000.0 * $sin(angle))));
        send(clamp16(int'(3000.0 * $cos(angle + 0.3))), clamp16(int'(3000.0 * $sin(angle + 0.3))));
      end
    end

    // Apply random vectors
    $display("tb_cordic: random vectors");
    for (int n = 0; n < count; n++) begin
      if (n % 2 == 0) begin
        send(int'($signed(16'($urandom()))), int'($signed(16'($urandom()))));
      end else begin
        real angle;
        real radius;
        angle  = TWO_PI * real'($urandom_range(65535)) / 65536.0;
        radius = real'($urandom_range(32767));
        if ($urandom_range(1) == 0) radius = radius / real'(1 << $urandom_range(12));
        send(clamp16(int'(radius * $cos(angle))), clamp16(int'(radius * $sin(angle))));
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (LATENCY + 4) @(negedge clk);
    $fclose(file);

    if (pending.size() != 0) fail($sformatf("%0d vectors never came out", pending.size()));
    $display("tb_cordic: %0d results, %0d phase and gain checks, worst phase error %f LSB",
             results, checked_phase, worst_phase);
    $display("tb_cordic: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0 && checked_phase > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $fatal(1, "tb_cordic failed");
    end
  end

endmodule
