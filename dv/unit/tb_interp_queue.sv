// Timing NCO step queue testbench

module tb_interp_queue;
  import snf_pkg::*;

  localparam longint TWO_32 = 64'h1_0000_0000;
  localparam longint STEP_LIMIT = (64'd1 << 30) - 1;
  localparam longint PIECE_UNIT = 64'd1 << 26;
  localparam int PIECE_MAX = 15;
  localparam longint STROBE_LATENCY = 13;
  localparam longint FREQ = 64'h8000_0000;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Results
  int     errors = 0;
  longint checks = 0;
  longint strobes = 0;
  longint merges = 0;
  longint saturations = 0;
  longint shared = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) $display("[%0d] ERROR: %s", cycle, msg);
  endtask

  // DUT signals
  logic                         in_valid;
  sample_t                      in_sample;
  logic       [    INDEX_W-1:0] in_index;
  cfg_t                         cfg;
  ctrl_t                        ctrl;
  nco_ctrl_t  [NUM_FINGERS-1:0] nco;
  chip_taps_t [NUM_FINGERS-1:0] taps;

  snf_interp u_interp (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (in_valid),
      .i_sample(in_sample),
      .i_index (in_index),
      .i_cfg   (cfg),
      .i_ctrl  (ctrl),
      .i_nco   (nco),
      .o_taps  (taps)
  );

  // Reference NCO of finger 0, written from the unit guide
  typedef struct {
    longint n;
    int     fine;
    longint due;
  } chip_t;

  bit     waiting = 1'b0;
  bit     running = 1'b0;
  longint start_index;
  longint start_phase;
  longint freq;
  longint phase;
  bit     hold_valid = 1'b0;
  longint hold;
  bit     slot_valid = 1'b0;
  longint slot;
  int     backlog = 0;
  bit     held = 1'b0;
  longint held_n;
  chip_t  chip_q            [$];

  function automatic longint clamp_step(longint value);
    if (value > STEP_LIMIT) return STEP_LIMIT;
    if (value < -STEP_LIMIT) return -STEP_LIMIT;
    return value;
  endfunction

  function automatic int clamp_piece(int value);
    if (value > PIECE_MAX) return PIECE_MAX;
    if (value < -PIECE_MAX) return -PIECE_MAX;
    return value;
  endfunction

  task automatic take(longint n, longint residue);
    chip_t c;
    c.n = n;
    c.fine = int'(residue >> 26);
    c.due = -1;
    chip_q.push_back(c);
  endtask

  // Run one sample through the reference NCO
  task automatic model_sample(longint n);
    longint sum;
    longint d;
    if (waiting && n == start_index) begin
      take(n, start_phase);
      phase   = start_phase;
      waiting = 1'b0;
      running = 1'b1;
    end else if (running) begin
      d = slot_valid ? slot : 0;
      slot_valid = 1'b0;
      sum = phase + freq + d;
      checks++;
      if (sum <= phase || sum >= phase + TWO_32)
        fail($sformatf("sample %0d increment %0d out of range", n, freq + d));
      if (sum >= TWO_32) begin
        take(n, sum - TWO_32);
        phase = sum - TWO_32;
      end else begin
        phase = sum;
      end
    end
  endtask

  // Step the reference model and check the strobes, at the end of every cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      waiting    = 1'b0;
      running    = 1'b0;
      hold_valid = 1'b0;
      slot_valid = 1'b0;
      backlog    = 0;
      held       = 1'b0;
      chip_q.delete();
    end else begin
      bit kill;
      chip_t seen;
      longint value;
      int piece;

      // Process the sample presented last cycle
      kill = nco[0].arm || nco[0].stop;
      if (held && !kill) model_sample(held_n);
      held = 1'b0;

      // Apply this cycle's controls
      if (nco[0].arm) begin
        while (chip_q.size() > 0 && (chip_q[$].due < 0 || chip_q[$].due > cycle))
        void'(chip_q.pop_back());
        waiting     = 1'b1;
        running     = 1'b0;
        start_index = longint'(nco[0].start_index);
        start_phase = longint'(nco[0].start_phase);
        freq        = longint'(nco[0].freq);
        phase       = 0;
        hold_valid  = 1'b0;
        slot_valid  = 1'b0;
        backlog     = 0;
      end else if (waiting || running) begin
        if (nco[0].freq_valid) freq = longint'(nco[0].freq);

        // Move the hold and the next nudge piece to an empty slot
        if (!slot_valid && (hold_valid || backlog != 0)) begin
          piece      = clamp_piece(backlog);
          slot       = (hold_valid ? hold : 0) + longint'(piece) * PIECE_UNIT;
          slot_valid = 1'b1;
          if (hold_valid && piece != 0) shared++;
          hold_valid = 1'b0;
          backlog -= piece;
        end

        // Queue a new step, merged with a waiting hold
        if (nco[0].step) begin
          value = longint'(nco[0].phase_step);
          if (hold_valid) begin
            merges++;
            if (clamp_step(hold + value) != hold + value) saturations++;
            hold = clamp_step(hold + value);
          end else begin
            hold       = value;
            hold_valid = 1'b1;
          end
        end
        if (ctrl.nudge_valid && ctrl.nudge_finger == '0) backlog += int'(ctrl.nudge_step);
      end

      // Date the chips whose third later sample is presented now
      if (in_valid) begin
        held   = 1'b1;
        held_n = longint'(in_index);
        foreach (chip_q[i]) begin
          if (chip_q[i].n == longint'(in_index) - 3) chip_q[i].due = cycle + STROBE_LATENCY;
        end
      end

      // Check the strobes
      if (taps[0].strobe) begin
        strobes++;
        checks++;
        if (chip_q.size() == 0) begin
          fail($sformatf("unexpected strobe index %0d fine %0d", taps[0].index, taps[0].fine));
        end else begin
          seen = chip_q.pop_front();
          if (seen.n != longint'(taps[0].index) || seen.fine != int'(taps[0].fine) ||
              seen.due != cycle)
            fail($sformatf(
                 "strobe index %0d fine %0d, expected index %0d fine %0d at cycle %0d",
                 taps[0].index,
                 taps[0].fine,
                 seen.n,
                 seen.fine,
                 seen.due
                 ));
        end
      end
      if (chip_q.size() > 0 && chip_q[0].due >= 0 && chip_q[0].due < cycle) begin
        fail($sformatf("missing strobe for index %0d", chip_q[0].n));
        void'(chip_q.pop_front());
      end
      for (int f = 1; f < NUM_FINGERS; f++) begin
        if (taps[f].strobe) fail($sformatf("strobe on idle finger %0d", f));
      end
    end
  end

  // Stimulus, driven on the falling edge
  longint next_index = 0;

  task automatic tick(bit valid, bit step = 1'b0, longint value = 0, int nudge_value = 0);
    @(negedge clk);
    in_valid          = valid;
    in_index          = INDEX_W'(next_index);
    in_sample.re      = SAMPLE_W'(next_index * 37 % 2001 - 1000);
    in_sample.im      = SAMPLE_W'(next_index * 53 % 1501 - 750);
    nco[0].step       = step;
    nco[0].phase_step = PHASE_W'(value);
    ctrl.nudge_valid  = (nudge_value != 0);
    ctrl.nudge_step   = 8'(nudge_value);
    if (valid) next_index++;
  endtask

  task automatic idle(int count);
    repeat (count) tick(1'b0);
  endtask

  task automatic samples(int count);
    repeat (count) tick(1'b1);
  endtask

  task automatic arm(longint phase_value);
    @(negedge clk);
    in_valid           = 1'b0;
    nco[0].arm         = 1'b1;
    nco[0].start_index = INDEX_W'(next_index + 2);
    nco[0].start_phase = PHASE_W'(phase_value);
    nco[0].freq        = PHASE_W'(FREQ);
    @(negedge clk);
    nco[0].arm = 1'b0;
  endtask

  // Merge two steps in the hold behind a third in the slot
  // Every case starts from a fresh arm with the low 26 bits of the phase set,
  // so a merge that is one off the limit moves the next fine value.
  task automatic merge_case(string name, longint first, longint second, longint third);
    $display("queue: %s, steps %0d then %0d and %0d merged while paused", name, first, second,
             third);
    arm(64'h4BFF_FFFF);
    samples(6);
    tick(1'b0, 1'b1, first);
    idle(2);
    tick(1'b0, 1'b1, second);
    tick(1'b0, 1'b1, third);
    idle(3);
    samples(24);
  endtask

  task automatic test_directed();

    // Merges within the limit and at it
    merge_case("merge", 64'h0C00_0000, 64'h0800_0000, 64'h0400_0000);
    merge_case("saturate high", 64'h0400_0000, 64'h3000_0000, 64'h2000_0000);
    merge_case("just under the high limit", -64'h0400_0000, 64'h2000_0000, 64'h1FFF_FFFF);
    merge_case("one over the high limit", 64'h0800_0000, 64'h2000_0000, 64'h2000_0000);
    merge_case("saturate low", -64'h0800_0000, -64'h3000_0000, -64'h3000_0000);
    merge_case("exactly minus 2^30", 64'h0400_0000, -64'h3000_0000, -64'h1000_0000);
    merge_case("just inside the low limit", 64'h0400_0000, -64'h2000_0000, -64'h1FFF_FFFF);
    merge_case("opposite signs", 64'h0400_0000, 64'h3FFF_FFFF, -64'h3FFF_FFFF);

    // Three steps in a row, the last arriving as a sample frees the slot
    $display("queue: steps in three cycles in a row around a sample");
    tick(1'b0, 1'b1, 64'h1000_0000);
    tick(1'b0, 1'b1, 64'h3800_0000);
    tick(1'b1, 1'b1, 64'h1000_0000);
    tick(1'b0);
    tick(1'b1, 1'b1, -64'h0800_0000);
    samples(6);

    // Steps during nudges, with pauses while a piece waits in the slot
    $display("queue: steps during a nudge of +40/64 and one of -40/64 chip");
    tick(1'b1, 1'b0, 0, 40);
    idle(2);
    tick(1'b0, 1'b1, 64'h2000_0000);
    tick(1'b1);
    idle(2);
    tick(1'b1, 1'b1, -64'h1000_0000);
    samples(8);
    tick(1'b1, 1'b0, 0, -40);
    tick(1'b0, 1'b1, -64'h3000_0000);
    tick(1'b0, 1'b1, -64'h3000_0000);
    tick(1'b1);
    idle(3);
    samples(10);
  endtask

  // Random steps, nudges and gaps
  task automatic test_random(int count);
    $display("queue: %0d random cycles", count);
    for (int i = 0; i < count; i++) begin
      bit     valid = ($urandom_range(99) < 55);
      bit     step = ($urandom_range(99) < 30);
      longint value;
      int     nudge_value = 0;
      case ($urandom_range(
          3
      ))
        0: value = STEP_LIMIT - longint'($urandom_range(3));
        1: value = -STEP_LIMIT + longint'($urandom_range(3));
        default: value = longint'($urandom_range(32'(2 * STEP_LIMIT))) - STEP_LIMIT;
      endcase
      if ($urandom_range(99) < 3 && backlog < 200 && backlog > -200)
        nudge_value = int'($urandom_range(160)) - 80;
      tick(valid, step, value, nudge_value);
      if ($urandom_range(999) < 5) idle(int'($urandom_range(40)));
    end
  endtask

  // Main sequence
  initial begin
    string test_name;
    int    seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_interp_queue: test %s seed %0d", test_name, seed);
    in_valid  = 1'b0;
    in_sample = '0;
    in_index  = '0;
    cfg       = '0;
    ctrl      = '0;
    nco       = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "directed": test_directed();
      "random": begin
        arm(64'h4BFF_FFFF);
        test_random(20000);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    // Drain the queue and the strobes
    tick(1'b0);
    samples(40);
    tick(1'b0);
    repeat (40) @(posedge clk);
    if (hold_valid || slot_valid || backlog != 0) fail("queue not drained at the end");
    foreach (chip_q[i]) begin
      if (chip_q[i].due >= 0) fail($sformatf("strobe for index %0d never came", chip_q[i].n));
    end

    $display("%0d strobes, %0d merges, %0d saturated, %0d holds moved with a nudge piece", strobes,
             merges, saturations, shared);
    if (test_name == "directed") begin
      checks++;
      if (merges < 10 || saturations < 4 || shared < 1)
        fail("directed cases did not reach the merges, saturations and nudge pieces planned");
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (checks == 0) $display("TEST FAILED: no checks ran");
    else if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
