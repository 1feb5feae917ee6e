// Carrier loops unit testbench

module tb_carrier;
  import snf_pkg::*;

  localparam int WATCHDOG_CYCLES = 300_000;
  localparam real PI = 3.14159265358979323846;
  localparam longint WORD_MASK = 64'hFFFF_FFFF;
  localparam longint BIN = longint'(1) << 21;
  localparam longint RATE_LIMIT = longint'(1) << 30;
  localparam int SUM_W = DUMP_W + 2;
  localparam int SETTLE_CYCLES = 30;
  localparam int TRANSITION_ANGLE = 768;

  // Bit-exact model of the documented loop arithmetic
  class carrier_model;
    longint freq;
    bit     centre;
    int     phase;

    // FLL state
    bit     fll_running;
    int     fll_count;
    bit     discard;
    int     stage;
    int     part;
    bit     reference;
    int     updates;
    bit     fresh;
    longint bias;
    longint sum_re;
    longint sum_im;
    longint current_re;
    longint current_im;
    longint rate;
    int     products;
    int     rate_saturations;
    int     steps_taken;
    int     transitions;

    // AFC state
    bit     afc_running;
    longint average;

    function new();
      freq   = 0;
      centre = 1;
      clear();
    endfunction

    function void clear();
      fll_running = 0;
      fll_count = 0;
      discard = 0;
      stage = 0;
      part = 0;
      reference = 0;
      updates = 0;
      rate = 0;
      fresh = 1;
      bias = 0;
      afc_running = 0;
      average = 0;
      phase = 0;
    endfunction

    function void set_word(longint word);
      freq   = word & WORD_MASK;
      centre = 0;
      clear();
    endfunction

    function void restore(longint centre_word);
      freq   = centre_word & WORD_MASK;
      centre = 1;
      clear();
    endfunction

    function void fll_start(cfg_t cfg);
      fll_running = cfg.fll_dumps != 0;
      fll_count = 0;
      discard = 0;
      stage = 0;
      part = 0;
      reference = 0;
      updates = 0;
      rate = 0;
      fresh = 1;
      bias = 0;
    endfunction

    function void afc_start();
      afc_running = 1;
      average = 0;
      phase = 0;
      fll_running = 0;
    endfunction

    function void step(longint amount);
      if (amount != 0) begin
        freq   = (freq + amount) & WORD_MASK;
        centre = 0;
      end
    endfunction

    // Normalize one coherent sum to a 16-bit mantissa
    function void normalize(longint re, longint im, output longint re_mant, output longint im_mant);
      longint magnitude = (re < 0 ? -re - 1 : re) | (im < 0 ? -im - 1 : im);
      int     lead = 0;
      for (int b = 1; b < SUM_W; b++) if (magnitude[b]) lead = b;
      re_mant = (re <<< 14) >>> lead;
      im_mant = (im <<< 14) >>> lead;
    endfunction

    // Vectoring CORDIC of the symbol unit, 65536 = 2 pi inside, 4096 = 2 pi out
    function int cordic_phase(longint re, longint im);
      int     table_atan[12] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5};
      longint x = re;
      longint y = im;
      longint z = 0;
      longint dx;
      longint dy;
      if (re < 0) begin
        x = -re;
        y = -im;
        z = 32768;
      end
      for (int i = 0; i < 12; i++) begin
        dx = y >>> i;
        dy = x >>> i;
        if (y >= 0) begin
          x += dx;
          y -= dy;
          z += table_atan[i];
        end else begin
          x -= dx;
          y += dy;
          z -= table_atan[i];
        end
        z &= 65535;
      end
      return int'(((z + 8) >> 4) % 4096);
    endfunction

    function longint wrap(longint value, int bits);
      value &= (longint'(1) << bits) - 1;
      return value >= (longint'(1) << (bits - 1)) ? value - (longint'(1) << bits) : value;
    endfunction

    function void dump(cfg_t cfg, longint re, longint im);
      longint re_mant;
      longint im_mant;
      longint dot;
      longint cross_product;
      longint angle;
      longint error_word;
      longint proportional;
      longint integral;
      bit     skip;
      bit     first;
      bit     last;
      bit     reference_now;
      bit     pair;
      bit     biased;
      bit     step_up;
      bit     settled;
      int     part_next;
      int     base;
      int     chips_log = 0;
      if (!fll_running) return;
      for (int b = 0; b < SF_W; b++) if ((((cfg.dump_chips - 1) >> b) & 1) != 0) chips_log = b + 1;
      skip = discard;
      discard = 0;
      fll_count++;
      if (fll_count == cfg.fll_dumps) fll_running = 0;

      // Coherent sum of 4^stage dumps
      first = skip || part == 0;
      part_next = first ? 1 : part + 1;
      last = part_next == (1 << (2 * stage));
      reference_now = reference && !skip;
      pair = last && reference_now;
      biased = pair && fresh;
      if (skip || pair) fresh = 0;
      step_up = pair && stage < cfg.fll_steps && chips_log + 2 * stage + 2 <= 16 &&
          cfg.fll_k1 < 16 && updates + 1 == (1 << (cfg.fll_k1 + 1));
      base = chips_log + 2 * stage;
      settled = cfg.fll_k1 != 0 &&
          (stage != 0 || (cfg.fll_k1 < 16 && updates >= (1 << (cfg.fll_k1 + 1))));
      sum_re = wrap(first ? re : sum_re + re, SUM_W);
      sum_im = wrap(first ? im : sum_im + im, SUM_W);
      part = last ? 0 : part_next;
      reference = last ? !step_up : reference_now;
      if (step_up) begin
        stage++;
        updates = 0;
        steps_taken++;
      end else if (pair) begin
        updates++;
      end
      if (!last) return;

      // Angle between this sum and the last
      normalize(sum_re, sum_im, re_mant, im_mant);
      if (pair) begin
        dot = ((re_mant * current_re) >>> 1) + ((im_mant * current_im) >>> 1);
        cross_product = ((im_mant * current_re) >>> 1) - ((re_mant * current_im) >>> 1);
        angle = wrap(cordic_phase(wrap(dot >>> 15, 16), wrap(cross_product >>> 15, 16)), 12);
        if (biased) angle = wrap(angle - bias, 12);
        error_word = angle <<< 19;
        proportional = cfg.fll_k1 == 0 ? 0 : error_word >>> (cfg.fll_k1 + base);
        integral = cfg.fll_k2 == 0 ? 0 : error_word >>> (cfg.fll_k2 + base);
        if (settled && (angle >= TRANSITION_ANGLE || angle <= -TRANSITION_ANGLE)) begin
          proportional = 0;
          integral = 0;
          transitions++;
        end
        rate += integral;
        if (rate > RATE_LIMIT) begin
          rate = RATE_LIMIT;
          rate_saturations++;
        end
        if (rate < -RATE_LIMIT) begin
          rate = -RATE_LIMIT;
          rate_saturations++;
        end
        step(proportional + rate);
        products++;
        if (step_up) rate = 0;
      end
      current_re = re_mant;
      current_im = im_mant;
    endfunction

    function void diff(cfg_t cfg, int diff_phase, int magnitude);
      longint folded;
      longint difference;
      int     sf_log = 0;
      if (!afc_running || magnitude == 0) return;
      folded = (longint'(diff_phase) * (cfg.dqpsk ? 4 : 2)) & 4095;
      difference = ((folded <<< 14) - average) & ((longint'(1) << 26) - 1);
      if (difference >= (longint'(1) << 25)) difference -= longint'(1) << 26;
      average = (average + (difference >>> cfg.afc_avg_shift)) & ((longint'(1) << 26) - 1);
      if (average >= (longint'(1) << 25)) average -= longint'(1) << 26;
      phase = cfg.dqpsk ? int'((average + 32768) >>> 16) : int'((average + 16384) >>> 15);
      for (int b = 0; b < SF_W; b++) if ((((cfg.sf - 1) >> b) & 1) != 0) sf_log = b + 1;
      if (cfg.afc_gain != 0) begin
        step((average <<< (cfg.dqpsk ? 3 : 4)) >>> (sf_log + cfg.afc_gain));
      end
    endfunction
  endclass

  // DUT
  logic                           clk = 1'b0;
  logic                           rst_n;
  cfg_t                           cfg;
  carrier_cmd_t                   cmd;
  logic         [   FINGER_W-1:0] main_finger;
  prompt_dump_t [NUM_FINGERS-1:0] dump;
  diff_phase_t                    diff;
  logic         [     FREQ_W-1:0] freq;
  logic                           fll_running;
  logic signed  [    ANGLE_W-1:0] afc_phase;

  snf_carrier u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_cmd        (cmd),
      .i_main_finger(main_finger),
      .i_dump       (dump),
      .i_diff       (diff),
      .o_freq       (freq),
      .o_fll_running(fll_running),
      .o_afc_phase  (afc_phase)
  );

  always #1 clk = ~clk;

  carrier_model model = new();
  int           checks;
  int           errors;
  longint       cycle;
  int           rate_sat_seen;
  string        test_name;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cycle, what);
  endtask

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
    if (rst_n && u_dut.u_fll.filter_valid_r && u_dut.u_fll.rate_sat) rate_sat_seen++;
  end

  // Compare with the model once the pipelines have settled
  task automatic settle_and_compare(string what);
    repeat (SETTLE_CYCLES) @(negedge clk);
    checks++;
    if (longint'(freq) != model.freq || int'(afc_phase) != model.phase ||
        u_dut.centre_r != model.centre || fll_running != model.fll_running) begin
      fail($sformatf(
           "%s: freq %h phase %0d FLL running %0d, expected %h phase %0d FLL running %0d",
           what,
           freq,
           afc_phase,
           fll_running,
           model.freq,
           model.phase,
           model.fll_running
           ));
    end
  endtask

  task automatic pulse_cmd(carrier_cmd_t value);
    @(negedge clk);
    cmd = value;
    @(negedge clk);
    cmd = '0;
  endtask

  task automatic set_word(longint word);
    carrier_cmd_t value = '0;
    value.set_valid = 1'b1;
    value.set_freq  = 32'(word);
    pulse_cmd(value);
    model.set_word(word);
  endtask

  task automatic restore();
    carrier_cmd_t value = '0;
    value.restore = 1'b1;
    pulse_cmd(value);
    model.restore(longint'(cfg.search_centre));
  endtask

  task automatic fll_start();
    carrier_cmd_t value = '0;
    value.fll_start = 1'b1;
    pulse_cmd(value);
    model.fll_start(cfg);
  endtask

  task automatic afc_start();
    carrier_cmd_t value = '0;
    value.afc_start = 1'b1;
    pulse_cmd(value);
    model.afc_start();
  endtask

  task automatic fll_bias(int value);
    carrier_cmd_t command = '0;
    command.fll_bias_valid = 1'b1;
    command.fll_bias = ANGLE_W'(value);
    pulse_cmd(command);
    model.bias = longint'(value);
  endtask

  task automatic discard();
    carrier_cmd_t value = '0;
    value.discard = 1'b1;
    pulse_cmd(value);
    model.discard = model.fll_running;
  endtask

  // Present a dump on the main finger, with other fingers busy too
  task automatic send_dump(longint re, longint im);
    @(negedge clk);
    for (int f = 0; f < NUM_FINGERS; f++) begin
      dump[f].valid = 1'($urandom_range(0, 1));
      dump[f].re = DUMP_W'($urandom());
      dump[f].im = DUMP_W'($urandom());
      dump[f].sym_aligned = 1'b0;
    end
    dump[main_finger].valid = 1'b1;
    dump[main_finger].re = DUMP_W'(re);
    dump[main_finger].im = DUMP_W'(im);
    model.dump(cfg, re, im);
    @(negedge clk);
    for (int f = 0; f < NUM_FINGERS; f++) dump[f].valid = 1'b0;
  endtask

  task automatic send_diff(int diff_phase, int magnitude);
    @(negedge clk);
    diff.valid = 1'b1;
    diff.phase = ANGLE_W'(diff_phase);
    diff.mag   = CORDIC_W'(magnitude);
    model.diff(cfg, int'($signed(ANGLE_W'(diff_phase))), magnitude);
    @(negedge clk);
    diff.valid = 1'b0;
  endtask

  function automatic longint gaussian();
    real total = 0.0;
    for (int i = 0; i < 12; i++) total += real'($urandom_range(0, 65535)) / 65536.0;
    return longint'((total - 6.0) * 65536.0);
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic longint signed_word(longint word);
    word &= WORD_MASK;
    return word >= (longint'(1) << 31) ? word - (longint'(1) << 32) : word;
  endfunction

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    model = new();
    model.freq = longint'(cfg.search_centre);
  endtask

  // Tests
  task automatic test_set_restore();
    cfg.search_centre = 32'h0123_4567;
    apply_reset();
    settle_and_compare("after reset");
    check(freq == 32'h0123_4567, "o_freq is search_centre after reset");

    cfg.search_centre = 32'h0765_4321;
    model.freq = longint'(cfg.search_centre);
    settle_and_compare("centre follows the configuration");

    set_word(64'h0765_4321 + 3 * BIN);
    settle_and_compare("set_valid");
    cfg.search_centre = 32'h1111_0000;
    settle_and_compare("set word is kept when the centre changes");
    check(freq == 32'h0765_4321 + 32'(3 * BIN), "o_freq is the set word");

    // Move both loops, then restore
    cfg.fll_k1 = 5'd2;
    cfg.fll_k2 = 5'd6;
    cfg.fll_dumps = 16'd50;
    cfg.dump_chips = SF_W'(64);
    cfg.dqpsk = 1'b1;
    cfg.sf = SF_W'(64);
    cfg.afc_avg_shift = 4'd2;
    cfg.afc_gain = 5'd4;
    fll_start();
    for (int m = 0; m < 6; m++) begin
      send_dump(longint'(1.0e6 * $cos(0.3 * m)), longint'(1.0e6 * $sin(0.3 * m)));
      settle_and_compare("FLL step");
    end
    afc_start();
    for (int m = 0; m < 6; m++) begin
      send_diff(1024 * $urandom_range(0, 3) + 200, 5000);
      settle_and_compare("AFC step");
    end
    $display("set_restore: loops moved the word to %h, AFC phase %0d", freq, afc_phase);
    check(afc_phase != '0 && freq != 32'h0765_4321 + 32'(3 * BIN), "loops moved the word");
    restore();
    settle_and_compare("restore");
    check(freq == 32'h1111_0000 && afc_phase == '0,
          "restore loads search_centre and clears the AFC");
    for (int m = 0; m < 4; m++) begin
      send_dump(longint'(1.0e6 * $cos(0.3 * m)), 12345);
      send_diff(300, 5000);
    end
    settle_and_compare("loops stay off after restore");
    check(freq == 32'h1111_0000, "no loop runs after restore");

    // set_valid also clears a running loop
    set_word(64'h2000_0000);
    fll_start();
    send_dump(1000000, 0);
    set_word(64'h3000_0000);
    send_dump(0, 1000000);
    send_dump(-1000000, 0);
    settle_and_compare("set_valid stops the FLL");
    check(freq == 32'h3000_0000, "set_valid clears the loops");

    // Hand-off: set_valid and fll_start in the same cycle start a fresh FLL
    begin
      carrier_cmd_t value = '0;
      value.set_valid = 1'b1;
      value.set_freq  = 32'h3100_0000;
      value.fll_start = 1'b1;
      pulse_cmd(value);
      model.set_word(64'h3100_0000);
      model.fll_start(cfg);
    end
    for (int m = 0; m < 4; m++) begin
      send_dump(longint'(1.0e6 * $cos(0.2 * m)), longint'(1.0e6 * $sin(0.2 * m)));
      settle_and_compare("FLL after a same-cycle set and start");
    end
    check(freq != 32'h3100_0000, "FLL runs after a same-cycle set and start");
  endtask

  // Closed loop: the dumps rotate by the residual between the true carrier and o_freq
  task automatic test_fll(bit use_discard, int dump_chips);
    longint centre = 64'h0100_0000;
    longint truth;
    longint residual;
    longint held;
    real    amplitude = 4.0e6;
    real    noise_rms = amplitude * 0.03;
    real    angle = 0.0;
    int     changes;
    cfg.search_centre = 32'(centre);
    cfg.fll_k1 = 5'd2;
    cfg.fll_k2 = 5'd6;
    cfg.fll_dumps = 16'd64;
    cfg.dump_chips = SF_W'(dump_chips);
    apply_reset();
    set_word(centre + 2 * BIN);
    truth = centre + 2 * BIN + (longint'(1) << 20);
    fll_start();
    $display("fll: residual %0d (half a bin), %0d dumps of %0d chips, k1 %0d k2 %0d", truth - freq,
             cfg.fll_dumps, dump_chips, cfg.fll_k1, cfg.fll_k2);
    for (int m = 0; m < cfg.fll_dumps; m++) begin
      residual = signed_word(truth - longint'(freq));
      angle += 2.0 * PI * real'(residual) * 2.0 * real'(dump_chips) / 4294967296.0;
      if (use_discard && m == 30) begin
        main_finger = main_finger + 1'b1;
        discard();
        angle += 1.3;
      end
      send_dump(longint'(amplitude * $cos(angle) + noise_rms * real'(gaussian()) / 65536.0),
                longint'(amplitude * $sin(angle) + noise_rms * real'(gaussian()) / 65536.0));
      settle_and_compare("FLL update");
      if (m % 16 == 15) begin
        $display("fll: after %0d dumps residual %0d", m + 1, signed_word(truth - longint'(freq)));
      end
    end
    residual = signed_word(truth - longint'(freq));
    $display("fll: final residual %0d (limit %0d), %0d cross_product products", residual,
             longint'(1) << 17, model.products);
    check(residual < (longint'(1) << 17) && residual > -(longint'(1) << 17), "FLL within 1/16 bin");
    check(model.products == cfg.fll_dumps - (use_discard ? 2 : 1),
          "one cross_product product per dump pair");

    // Keep sending dumps: the word must hold
    held = longint'(freq);
    changes = 0;
    for (int m = 0; m < 40; m++) begin
      angle += 2.0 * PI * real'(signed_word(
          truth - longint'(freq)
      )) * 2.0 * real'(dump_chips) / 4294967296.0;
      send_dump(longint'(amplitude * $cos(angle)), longint'(amplitude * $sin(angle)));
      repeat (SETTLE_CYCLES) @(negedge clk);
      checks++;
      if (longint'(freq) != held) changes++;
    end
    $display("fll: word held at %h over 40 more dumps, %0d changes", held, changes);
    check(changes == 0, "FLL holds after fll_dumps");
  endtask

  // First dump lagging behind the new word, as finger 0 gives it when it starts ahead of the word
  // Chip c of the first dump lies at sample 2c from the finger's start, and the chips centred
  // before sample 15 still turn at the old word. Every later chip sits on the new word, which is
  // the carrier, so the loop should not move.
  task automatic test_fll_bias();
    int     dump_chips = 16;
    int     gap = 15;
    int     offset = 5 * 128 + 40;
    real    amplitude = 2.0e5;
    real    lag_step = 2.0 * PI * real'(offset) * 16384.0 / 4294967296.0;
    real    first_re;
    real    first_im;
    real    lag;
    int     span_sum = 0;
    int     bias;
    longint centre = 64'h0100_0000;
    longint word;
    longint moved                                                        [3];
    cfg.search_centre = 32'(centre);
    cfg.fll_k1 = 5'd2;
    cfg.fll_k2 = 5'd6;
    cfg.fll_steps = 3'd0;
    cfg.fll_dumps = 16'd4;
    cfg.dump_chips = SF_W'(dump_chips);

    // Sum the first dump chip by chip, and the bias as channel control forms it
    first_re = 0.0;
    first_im = 0.0;
    for (int c = 0; c < dump_chips; c++) begin
      lag = (gap > 2 * c) ? lag_step * real'(gap - 2 * c) : 0.0;
      if (gap > 2 * c) span_sum += gap - 2 * c;
      first_re += amplitude * $cos(-lag);
      first_im += amplitude * $sin(-lag);
    end
    bias = (offset * span_sum + 32 * dump_chips) / (64 * dump_chips);
    $display("fll_bias: offset %0d/128 bin, %0d samples of lag over the first dump, bias %0d",
             offset, span_sum, bias);

    // Run without the bias, with it, and with it and a discard before the first update
    for (int run = 0; run < 3; run++) begin
      apply_reset();
      word = centre + longint'(offset) * 16384;
      set_word(word);
      fll_start();
      if (run > 0) fll_bias(bias);
      if (run == 2) discard();
      send_dump(longint'(first_re), longint'(first_im));
      settle_and_compare("first dump");
      for (int m = 1; m < 4; m++) begin
        send_dump(longint'(amplitude * real'(dump_chips)), 0);
        settle_and_compare("later dump");
      end
      moved[run] = signed_word(longint'(freq) - word);
      $display("fll_bias: run %0d moved the word by %0d (%0.4f bin)", run, moved[run],
               real'(moved[run]) / real'(BIN));
    end
    check(magnitude(real'(moved[0])) > real'(BIN) / 16.0,
          "without the bias the lagging dump moves the word by more than 1/16 bin");
    check(magnitude(real'(moved[1])) < real'(BIN) / 64.0,
          "with the bias the word stays within 1/64 bin");
    check(magnitude(real'(moved[2])) > real'(BIN) / 16.0,
          "a discard before the first update drops the bias");
  endtask

  task automatic test_rate_saturation();
    cfg.fll_k1 = 5'd0;
    cfg.fll_k2 = 5'd1;
    cfg.fll_dumps = 16'd40;
    cfg.dump_chips = SF_W'(1);
    apply_reset();
    set_word(64'h4000_0000);
    fll_start();
    for (int m = 0; m < 30; m++) begin
      send_dump(longint'(1.0e6 * $cos(1.2 * m)), longint'(1.0e6 * $sin(1.2 * m)));
      settle_and_compare("rate update");
    end
    $display("rate: %0d saturations seen, %0d modelled", rate_sat_seen, model.rate_saturations);
    check(rate_sat_seen > 0 && rate_sat_seen == model.rate_saturations,
          "rate saturation seen and modelled");
  endtask

  // Restart a running FLL with fll_start alone, with no set or restore between
  task automatic test_fll_restart();
    int starts = 3;
    int dumps = 12;
    cfg.fll_k1 = 5'd2;
    cfg.fll_k2 = 5'd4;
    cfg.fll_dumps = 16'd40;
    cfg.dump_chips = SF_W'(64);
    apply_reset();
    set_word(64'h0500_0000);
    for (int start = 0; start < starts; start++) begin
      $display("fll_restart: start %0d with the word at %h, rate %0d before it", start + 1, freq,
               model.rate);
      fll_start();
      for (int m = 0; m < dumps; m++) begin
        real angle = 0.35 * real'(m) + 1.1 * real'(start);
        send_dump(longint'(1.0e6 * $cos(angle)), longint'(1.0e6 * $sin(angle)));
        settle_and_compare("FLL after a restart");
      end
    end
    $display("fll_restart: %0d cross products over %0d starts", model.products, starts);
    check(model.products == starts * (dumps - 1), "first dump after each start gives no step");
  endtask

  // Closed loop without noise at two signal levels against the loop of the specification
  task automatic test_fll_level();
    int     dump_chips = 100;
    int     dumps = 24;
    real    levels_db              [2] = '{0.0, -12.0};
    real    fraction_p;
    real    fraction_i;
    real    ideal_error;
    real    ideal_rate;
    real    worst;
    real    first_fraction;
    longint centre = 64'h0100_0000;
    longint truth;
    longint residual;
    longint start_error;
    cfg.search_centre = 32'(centre);
    cfg.fll_k1 = 5'd2;
    cfg.fll_k2 = 5'd6;
    cfg.fll_steps = 3'd0;
    cfg.fll_dumps = 16'(dumps);
    cfg.dump_chips = SF_W'(dump_chips);

    // Fractions of the error removed per update, D / 2^c times 2^-K
    fraction_p = real'(dump_chips) / 128.0 / 4.0;
    fraction_i = real'(dump_chips) / 128.0 / 64.0;
    foreach (levels_db[level]) begin
      real amplitude = 512.0 * real'(dump_chips) * $pow(10.0, levels_db[level] / 20.0);
      real angle = 0.4;
      apply_reset();
      set_word(centre);
      truth = centre + (longint'(1) << 20);
      start_error = truth - longint'(freq);
      ideal_error = real'(start_error);
      ideal_rate = 0.0;
      worst = 0.0;
      fll_start();
      $display("fll_level: dump amplitude %0.0f (%0.0f dB from the AGC target), residual %0d",
               amplitude, levels_db[level], start_error);
      for (int m = 0; m < dumps; m++) begin
        residual = signed_word(truth - longint'(freq));

        // Step the ideal loop with the error that rotates this dump
        if (m > 0) begin
          if (magnitude(real'(residual) - ideal_error) > worst)
            worst = magnitude(real'(residual) - ideal_error);
          ideal_rate += fraction_i * ideal_error;
          ideal_error -= fraction_p * ideal_error + ideal_rate;
        end
        angle += 2.0 * PI * real'(residual) * 2.0 * real'(dump_chips) / 4294967296.0;
        send_dump(longint'(amplitude * $cos(angle)), longint'(amplitude * $sin(angle)));
        settle_and_compare("FLL update");
        if (m == 1) begin
          first_fraction = 1.0 - real'(signed_word(truth - longint'(freq))) / real'(start_error);
        end
      end
      $display("fll_level: first update removed %0.4f of the error (specified %0.4f)",
               first_fraction, fraction_p + fraction_i);
      $display("fll_level: largest distance from the ideal loop %0.0f (%0.2f%% of the start)",
               worst, 100.0 * worst / real'(start_error));
      check(magnitude(first_fraction - (fraction_p + fraction_i)
            ) < 0.02 * (fraction_p + fraction_i), "first update within 2% of the specified gain");
      check(worst < 0.02 * real'(start_error), "pull-in within 2% of the ideal loop");
    end
  endtask

  // Stepped coherent length from 256 to 4,096 chips at a chip SNR of -15 dB
  task automatic test_fll_steps();
    int     dump_chips = 256;
    int     dumps = 9 + 36 + 170;
    real    amplitude = 1000.0;
    real    noise_rms = amplitude * $sqrt(1.0 / (2.0 * $pow(10.0, -15.0 / 10.0)));
    real    chip_noise = noise_rms * $sqrt(real'(dump_chips));
    real    angle = 1.0;
    longint centre = 64'h0100_0000;
    longint truth;
    longint residual;
    int     sign = $urandom_range(0, 1) ? 1 : -1;
    cfg.search_centre = 32'(centre);
    cfg.fll_k1 = 5'd2;
    cfg.fll_k2 = 5'd6;
    cfg.fll_steps = 3'd2;
    cfg.fll_dumps = 16'(dumps);
    cfg.dump_chips = SF_W'(dump_chips);
    apply_reset();
    set_word(centre);
    truth = centre + sign * (longint'(1) << 20);
    fll_start();
    $display("fll_steps: residual %0d, %0d dumps of %0d chips at -15 dB chip SNR, 2 steps",
             truth - longint'(freq), dumps, dump_chips);
    for (int m = 0; m < dumps; m++) begin
      residual = signed_word(truth - longint'(freq));
      angle += 2.0 * PI * real'(residual) * 2.0 * real'(dump_chips) / 4294967296.0;
      send_dump(longint'(real'(dump_chips) * amplitude * $cos(angle
                ) + chip_noise * real'(gaussian()) / 65536.0),
                longint'(real'(dump_chips) * amplitude * $sin(angle
                ) + chip_noise * real'(gaussian()) / 65536.0));
      repeat (SETTLE_CYCLES) @(negedge clk);
      checks++;
      if (longint'(freq) != model.freq || u_dut.u_fll.stage_r != 3'(model.stage)) begin
        fail($sformatf(
             "dump %0d: freq %h stage %0d, expected %h stage %0d",
             m,
             freq,
             u_dut.u_fll.stage_r,
             model.freq,
             model.stage
             ));
      end
      if (m == 8 || m == 44 || m == dumps - 1) begin
        $display("fll_steps: after %0d dumps stage %0d, residual %0d", m + 1, model.stage,
                 signed_word(truth - longint'(freq)));
      end
    end
    residual = signed_word(truth - longint'(freq));
    $display("fll_steps: final residual %0d, %0.3f cycles per 65,536-chip symbol (limit 1/8)",
             residual, real'(residual) * 65536.0 * 2.0 / 4294967296.0);
    check(model.steps_taken == 2, "two steps of the coherent length");
    check(residual < 4096 && residual > -4096, "within 1/8 cycle per 65,536-chip symbol");
  endtask

  // The coherent length stops at 65,536 chips
  task automatic test_fll_steps_cap();
    cfg.fll_k1 = 5'd1;
    cfg.fll_k2 = 5'd0;
    cfg.fll_steps = 3'd7;
    cfg.fll_dumps = 16'd40;
    cfg.dump_chips = SF_W'(8192);
    apply_reset();
    set_word(64'h0600_0000);
    fll_start();
    for (int m = 0; m < 40; m++) begin
      send_dump(longint'(1.0e6 * $cos(0.01 * m)), longint'(1.0e6 * $sin(0.01 * m)));
      settle_and_compare("FLL with a capped length");
    end
    $display("fll_steps_cap: stage %0d after 40 dumps of 8,192 chips, %0d updates", model.stage,
             model.products);
    check(model.stage == 1 && u_dut.u_fll.stage_r == 3'd1, "length stops at 32,768 chips");
  endtask

  // Data transitions in the dumps of a settled loop
  task automatic test_fll_transition(bit dqpsk);
    int     dump_chips = 256;
    int     dumps = 60;
    real    amplitude = 2.0e5;
    real    angle = 0.5;
    longint centre = 64'h0100_0000;
    longint truth;
    longint residual;
    longint worst = 0;
    int     flips = 0;
    cfg.search_centre = 32'(centre);
    cfg.fll_k1 = 5'd2;
    cfg.fll_k2 = 5'd0;
    cfg.fll_steps = 3'd0;
    cfg.fll_dumps = 16'(dumps);
    cfg.dump_chips = SF_W'(dump_chips);
    apply_reset();
    set_word(centre);
    truth = centre - (longint'(1) << 19);
    fll_start();
    $display("fll_transition: residual %0d, %0d dumps of %0d chips, %s transitions after dump 20",
             truth - longint'(freq), dumps, dump_chips, dqpsk ? "DQPSK" : "DBPSK");
    for (int m = 0; m < dumps; m++) begin
      residual = signed_word(truth - longint'(freq));
      angle += 2.0 * PI * real'(residual) * 2.0 * real'(dump_chips) / 4294967296.0;

      // Turn every fifth dump from dump 20 on by a data symbol
      if (m >= 20 && m % 5 == 0) begin
        angle += dqpsk ? PI / 2.0 * real'($urandom_range(1, 3)) : PI;
        flips++;
      end
      send_dump(longint'(amplitude * $cos(angle)), longint'(amplitude * $sin(angle)));
      settle_and_compare("FLL update");
      residual = signed_word(truth - longint'(freq));
      if (m >= 20 && magnitude(real'(residual)) > real'(worst))
        worst = longint'(magnitude(real'(residual)));
    end
    $display("fll_transition: %0d transitions, %0d dropped, largest residual after dump 20 %0d",
             flips, model.transitions, worst);
    check(model.transitions >= flips, "every transition dropped");
    check(worst < (longint'(1) << 14), "word within 1/128 bin through the transitions");
  endtask

  // Open loop: constant drift per symbol; closed loop: drift from the word error
  task automatic test_afc(bit dqpsk);
    int     sf = dqpsk ? 100 : 64;
    int     drift = dqpsk ? 150 : 300;
    int     points = dqpsk ? 4 : 2;
    int     step = 4096 / points;
    longint truth;
    real    phase_error;
    longint residual;
    int     changes = 0;
    longint held;
    cfg.dqpsk = dqpsk;
    cfg.sf = SF_W'(sf);
    cfg.afc_avg_shift = 4'd3;
    cfg.afc_gain = 5'd0;
    apply_reset();
    set_word(64'h0200_0000);
    afc_start();
    held = longint'(freq);
    $display("afc: %s, SF %0d, constant drift %0d per symbol, correction off",
             dqpsk ? "DQPSK" : "DBPSK", sf, drift);
    for (int m = 0; m < 150; m++) begin
      send_diff(step * $urandom_range(0, points - 1) + drift + $urandom_range(0, 12) - 6,
                $urandom_range(1000, 3000));
      if (m % 10 == 0) send_diff(0, 0);
      settle_and_compare("AFC average");
      if (longint'(freq) != held) changes++;
    end
    $display("afc: o_afc_phase %0d (drift %0d)", afc_phase, drift);
    check(int'(afc_phase) >= drift - 4 && int'(afc_phase) <= drift + 4,
          "AFC phase tracks the drift");
    check(changes == 0, "word unchanged with afc_gain 0");

    // Close the loop on the word
    cfg.afc_gain = 5'd4;
    apply_reset();
    set_word(64'h0200_0000);
    truth = 64'h0200_0000 + (longint'(drift) << 19) / sf;
    afc_start();
    $display("afc: correction on, afc_gain %0d, residual %0d", cfg.afc_gain,
             truth - longint'(freq));
    for (int m = 0; m < 400; m++) begin
      residual = signed_word(truth - longint'(freq));
      phase_error = real'(residual) * real'(sf) / 524288.0;
      send_diff(step * $urandom_range(0, points - 1) + int'(phase_error) + $urandom_range(0, 12
                ) - 6, $urandom_range(1000, 3000));
      settle_and_compare("AFC correction");
      if (m % 100 == 99) begin
        $display("afc: after %0d symbols residual %0d word units, AFC phase %0d", m + 1,
                 signed_word(truth - longint'(freq)), afc_phase);
      end
    end
    residual = signed_word(truth - longint'(freq));
    phase_error = real'(residual) * real'(sf) / 524288.0;
    check(phase_error > -3.0 && phase_error < 3.0, "AFC removes the frequency error");
    check(int'(afc_phase) >= -4 && int'(afc_phase) <= 4, "AFC phase returns to zero");
  endtask

  initial begin
    int seed;
    seed = 0;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "set_restore";
    $display("tb_carrier: test %s, seed %0d", test_name, seed);
    rst_n = 1'b0;
    cfg = '0;
    cmd = '0;
    main_finger = '0;
    dump = '0;
    diff = '0;
    repeat (4) @(negedge clk);

    case (test_name)
      "set_restore": test_set_restore();
      "fll": test_fll(0, 128);
      "fll_discard": test_fll(1, 100);
      "fll_bias": test_fll_bias();
      "rate_saturation": test_rate_saturation();
      "fll_restart": test_fll_restart();
      "fll_level": test_fll_level();
      "fll_steps": test_fll_steps();
      "fll_steps_cap": test_fll_steps_cap();
      "fll_transition_dbpsk": test_fll_transition(0);
      "fll_transition_dqpsk": test_fll_transition(1);
      "afc_dqpsk": test_afc(1);
      "afc_dbpsk": test_afc(0);
      default: fail({"unknown test ", test_name});
    endcase

    $display("tb_carrier: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
