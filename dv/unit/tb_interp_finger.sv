// Interpolator and finger testbench

module tb_interp_finger;
  import snf_pkg::*;

  localparam int FINGERS = NUM_FINGERS;
  localparam longint STROBE_LATENCY = 13;
  localparam longint WIPED_LATENCY = 1;
  localparam longint DUMP_LATENCY = 2;
  localparam longint DISC_LATENCY = 11;
  localparam longint LOCK_LATENCY = 11;
  localparam longint FREQ_LATENCY = 14;
  localparam longint CODE_PERIOD = 1023;
  localparam longint MAX_DUMP_CHIPS = 65536;
  localparam longint STEP_LIMIT = (1 << 30) - 1;
  localparam longint CORR_LIMIT = 1 << 24;
  localparam int PIECE_MAX = 15;
  localparam real TWO_PI = 6.283185307179586;
  localparam real PI = 3.141592653589793;
  localparam real TAP_BOUND = 0.53;
  localparam real DISC_REL_TOL = 0.0025;
  localparam real DISC_ABS_TOL = 16.0;
  localparam real LOCK_MARGIN = 0.02;
  localparam longint LOCK_TEST_CHIPS = 256;
  localparam longint LOCK_SYMBOL_TEST_CHIPS = 32;
  localparam longint TWO_32 = 64'h1_0000_0000;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Test settings
  string  test_name;
  int     seed;
  longint total_samples;
  longint max_cycles;
  real    valid_prob;
  bit     random_data;
  int     flip_chips;
  bit     rect_pulse;
  real    ppm;
  real    chip_time;
  real    first_chip;
  real    amplitude;
  real    carrier_phase;
  real    noise_sigma;
  real    settle_tau_limit;
  real    chip_limit;
  longint settle_sample;
  longint sym_len;
  bit     code_bits        [CODE_PERIOD];

  // Results
  longint merges = 0;
  int     errors = 0;
  longint checks = 0;
  longint faint_checks = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) $display("[%0d] ERROR: %s", cycle, msg);
  endtask

  // DUT signals
  logic                             in_valid;
  sample_t                          in_sample;
  logic           [    INDEX_W-1:0] in_index;
  cfg_t                             cfg;
  ctrl_t                            ctrl;
  nco_ctrl_t      [NUM_FINGERS-1:0] nco;
  chip_taps_t     [NUM_FINGERS-1:0] taps;
  code_chip_t     [NUM_FINGERS-1:0] code;
  finger_cmd_t                      cmd;
  logic                             symbol_locked;
  wiped_chip_t    [NUM_FINGERS-1:0] wiped;
  prompt_dump_t   [NUM_FINGERS-1:0] dump;
  finger_status_t [NUM_FINGERS-1:0] status;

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

  for (genvar f = 0; f < FINGERS; f++) begin : g_finger
    snf_finger #(
        .INDEX(f)
    ) u_finger (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_cfg          (cfg),
        .i_ctrl         (ctrl),
        .i_taps         (taps[f]),
        .i_code         (code[f]),
        .i_cmd          (cmd),
        .i_symbol_locked(symbol_locked),
        .o_nco          (nco[f]),
        .o_wiped        (wiped[f]),
        .o_dump         (dump[f]),
        .o_status       (status[f])
    );
  end

  // Arithmetic helpers
  function automatic longint floor_div(longint a, longint b);
    longint q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
    return q;
  endfunction

  function automatic longint pos_mod(longint a, longint b);
    return a - floor_div(a, b) * b;
  endfunction

  function automatic int chip_bit(longint k);
    return int'(code_bits[int'(pos_mod(k, CODE_PERIOD))]);
  endfunction

  // Find the longest sub-dump before symbol lock
  function automatic int sub_dump_limit();
    int limit = (int'(cfg.dump_chips) + 1) / 2;
    if (limit < 4) limit = 4;
    if (int'(cfg.sf) / 2 < limit) limit = int'(cfg.sf) / 2;
    return limit;
  endfunction

  // Step the lock counter up on a pass of the chosen sum, hold it when only the other sum passes
  function automatic int lock_outcome(int count, bit tested_pass, bit other_pass);
    if (tested_pass) return (count >= int'(cfg.lock_max)) ? int'(cfg.lock_max) : count + 1;
    if (other_pass) return count;
    return (count == 0) ? 0 : count - 1;
  endfunction

  // Turn the data phase by pi every flip_chips chips, as DBPSK ones. With
  // quiet_symbols set, the phase holds for that many symbols and then follows
  // data_phase, symbol by symbol.
  int quiet_symbols = 0;
  bit data_phase[];

  function automatic real data_sign(longint k);
    longint symbol;
    if (flip_chips <= 0) return 1.0;
    symbol = floor_div(k, flip_chips);
    if (quiet_symbols > 0) begin
      if (symbol < quiet_symbols) return 1.0;
      symbol = symbol - quiet_symbols;
      if (symbol >= data_phase.size()) symbol = data_phase.size() - 1;
      return data_phase[symbol] ? -1.0 : 1.0;
    end
    return (pos_mod(symbol, 2) != 0) ? -1.0 : 1.0;
  endfunction

  function automatic real chip_centre(longint k);
    return first_chip + real'(k) * chip_time;
  endfunction

  function automatic real gauss();
    real u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    real u2 = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  // Raised-cosine pulse, roll-off 0.5, time in chips
  function automatic real pulse(real tau);
    real x;
    real den;
    if (rect_pulse) return (tau >= -0.5 && tau < 0.5) ? 1.0 : 0.0;
    if (tau > 6.0 || tau < -6.0) return 0.0;
    den = 1.0 - tau * tau;
    x   = (tau == 0.0) ? 1.0 : $sin(PI * tau) / (PI * tau);
    if (den < 1.0e-9 && den > -1.0e-9) return (PI / 4.0) * $sin(PI * 1.0) / PI;
    return x * $cos(PI * 0.5 * tau) / den;
  endfunction

  function automatic int clamp12(real value);
    longint r = longint'($floor(value + 0.5));
    if (r > 2047) return 2047;
    if (r < -2048) return -2048;
    return int'(r);
  endfunction

  // Make the sample with index n
  task automatic make_sample(longint n, output int re, output int im);
    real    t = real'(n);
    real    acc = 0.0;
    longint centre_k;
    if (random_data) begin
      re = int'($urandom_range(4095)) - 2048;
      im = int'($urandom_range(4095)) - 2048;
      return;
    end
    centre_k = longint'($floor((t - first_chip) / chip_time));
    for (longint k = centre_k - 7; k <= centre_k + 8; k++) begin
      acc += data_sign(k) * ((chip_bit(k) != 0) ? -1.0 : 1.0) *
          pulse((t - chip_centre(k)) / chip_time);
    end
    re = clamp12(amplitude * acc * $cos(carrier_phase) + noise_sigma * gauss());
    im = clamp12(amplitude * acc * $sin(carrier_phase) + noise_sigma * gauss());
  endtask

  // Sample source and record
  int     rec_re           [];
  int     rec_im           [];
  longint rec_cycle        [];
  longint next_index = 0;
  bit     source_on = 1'b0;

  int     pause_left = 0;
  real    pause_prob = 0.0;

  always @(posedge clk) begin
    if (pause_left > 0) pause_left--;
    else if (pause_prob > 0.0 && real'($urandom()) / 4294967296.0 < pause_prob) pause_left = 60;
    if (source_on && next_index < total_samples && pause_left == 0 &&
        (valid_prob >= 1.0 || real'($urandom()) / 4294967296.0 < valid_prob)) begin
      int re;
      int im;
      make_sample(next_index, re, im);
      rec_re[next_index]    = re;
      rec_im[next_index]    = im;
      rec_cycle[next_index] = cycle + 1;
      if (next_index % 20000 == 0 && next_index > 0)
        $display("[%0d] %0d samples, %0d checks, %0d errors", cycle, next_index, checks, errors);
      in_valid     <= 1'b1;
      in_sample.re <= SAMPLE_W'(re);
      in_sample.im <= SAMPLE_W'(im);
      in_index     <= INDEX_W'(next_index);
      next_index = next_index + 1;
    end else begin
      in_valid <= 1'b0;
    end
  end

  function automatic real rec_value(longint i, bit imag);
    if (i < 0) return 0.0;
    return imag ? real'(rec_im[i]) : real'(rec_re[i]);
  endfunction

  // Exact cubic Lagrange value at time t (samples)
  function automatic real lagrange(real t, bit imag);
    longint m = longint'($floor(t));
    real mu = t - real'(m);
    real xm1 = rec_value(m - 1, imag);
    real x0 = rec_value(m, imag);
    real x1 = rec_value(m + 1, imag);
    real x2 = rec_value(m + 2, imag);
    return xm1 * (-mu * (mu - 1.0) * (mu - 2.0) / 6.0) + x0 * ((mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0) +
        x1 * (-(mu + 1.0) * mu * (mu - 2.0) / 2.0) + x2 * ((mu + 1.0) * mu * (mu - 1.0) / 6.0);
  endfunction

  // Behavioural code generators. A symbol timing step moves only the symbol
  // frame (sym_shift), as in the generators of the design.
  longint gen_k        [FINGERS];
  bit     gen_set      [FINGERS];
  longint gen_set_value[FINGERS];
  longint sym_shift    [FINGERS];

  always_comb begin
    for (int f = 0; f < FINGERS; f++) begin
      longint sym_chip;
      sym_chip            = pos_mod(gen_k[f] + sym_shift[f], sym_len);
      code[f].chip        = chip_bit(gen_k[f]) != 0;
      code[f].epoch       = CODE_PHASE_W'(pos_mod(gen_k[f], CODE_PERIOD));
      code[f].chip_in_sym = SF_W'(sym_chip);
      code[f].sym_index   = SYM_INDEX_W'(floor_div(gen_k[f] + sym_shift[f], sym_len));
      code[f].sym_start   = (sym_chip == 0);
      code[f].sym_mid     = (sym_chip == longint'(sym_len / 2));
    end
  end

  always @(posedge clk) begin
    for (int f = 0; f < FINGERS; f++) begin
      if (gen_set[f]) gen_k[f] <= gen_set_value[f];
      else if (taps[f].strobe) gen_k[f] <= gen_k[f] + 1;
    end
  end

  // Fingers placed off the path on purpose
  bit truth_off[FINGERS];

  // Timing NCO model
  typedef struct {
    longint n;
    int     fine;
    longint strobe_cycle;
  } chip_event_t;

  typedef struct {
    bit     waiting;
    bit     running;
    longint start_index;
    longint start_phase;
    longint freq;
    longint phase;
    int     nudge_left;
    longint nudge_from;
    bit     held;
    longint held_n;
    longint held_cycle;
  } nco_model_t;

  longint      step_value_q   [FINGERS] [$];
  longint      step_from_q    [FINGERS] [$];
  nco_model_t  model          [FINGERS];
  chip_event_t chip_q         [FINGERS] [$];
  longint      strobes        [FINGERS];
  longint      last_strobe_n  [FINGERS];
  longint      first_point_k  [FINGERS];
  longint      last_point_k   [FINGERS];
  bit          first_after_arm[FINGERS];
  longint      armed_index    [FINGERS];
  longint      armed_phase    [FINGERS];

  task automatic model_take(int f, longint n, longint residue);
    chip_event_t ev;
    ev.n = n;
    ev.fine = int'(residue >> 26);
    ev.strobe_cycle = -1;
    chip_q[f].push_back(ev);
  endtask

  task automatic model_sample(int f, longint n, longint presented);
    longint slot = 0;
    longint sum;
    if (model[f].waiting && n == model[f].start_index) begin
      model_take(f, n, model[f].start_phase);
      model[f].phase   = model[f].start_phase;
      model[f].waiting = 1'b0;
      model[f].running = 1'b1;
    end else if (model[f].running) begin
      if (step_value_q[f].size() > 0 && presented >= step_from_q[f][0]) begin
        slot += step_value_q[f].pop_front();
        void'(step_from_q[f].pop_front());
        if (step_from_q[f].size() > 0 && step_from_q[f][0] < presented + 1)
          step_from_q[f][0] = presented + 1;
      end
      if (model[f].nudge_left != 0 && presented >= model[f].nudge_from) begin
        int piece = model[f].nudge_left;
        if (piece > PIECE_MAX) piece = PIECE_MAX;
        if (piece < -PIECE_MAX) piece = -PIECE_MAX;
        slot += longint'(piece) * 64'd67108864;
        model[f].nudge_left -= piece;
      end
      sum = model[f].phase + model[f].freq + slot;
      if (sum <= model[f].phase || sum >= model[f].phase + TWO_32)
        fail($sformatf("finger %0d increment out of range", f));
      if (sum >= TWO_32) begin
        model_take(f, n, sum - TWO_32);
        model[f].phase = sum - TWO_32;
      end else begin
        model[f].phase = sum;
      end
    end
  endtask

  task automatic flush_events(int f, longint now);
    while (chip_q[f].size() > 0 &&
           (chip_q[f][$].strobe_cycle < 0 || chip_q[f][$].strobe_cycle > now)) begin
      void'(chip_q[f].pop_back());
    end
  endtask

  // Scoreboard records
  typedef struct {
    longint      due;
    wiped_chip_t value;
  } wiped_expect_t;

  typedef struct {
    longint due;
    longint e_re;
    longint e_im;
    longint p_re;
    longint p_im;
    longint l_re;
    longint l_im;
    int     chips;
    bit     aligned;
    bit     locked;
    real    tau_sum;
    int     tau_count;
    int     index;
    real    sub_sum;
  } dump_expect_t;

  typedef struct {
    longint due;
    longint chip_index;
    longint code_phase;
    int     fine;
    bit     sym_start;
    longint chip_in_sym;
    longint sym_index;
  } status_expect_t;

  typedef struct {
    longint       due;
    dump_expect_t dump;
    int           shift;
  } disc_expect_t;

  typedef struct {
    longint due;
    longint freq;
  } freq_expect_t;

  typedef struct {
    longint due;
    int     count;
    int     lowest;
    int     highest;
    bit     faint;
    bit     faint_known;
  } lock_expect_t;

  bit             active        [FINGERS];
  wiped_expect_t  wiped_q       [FINGERS] [$];
  dump_expect_t   dump_q        [FINGERS] [$];
  status_expect_t status_q      [FINGERS] [$];
  disc_expect_t   disc_q        [FINGERS] [$];
  freq_expect_t   freq_q        [FINGERS] [$];
  lock_expect_t   lock_q        [FINGERS] [$];
  dump_expect_t   acc           [FINGERS];
  int             dumps_seen    [FINGERS];
  longint         base_freq     [FINGERS];
  longint         corr          [FINGERS];
  int             lock_count    [FINGERS];
  real            lock_sum      [FINGERS];
  real            lock_sub_sum  [FINGERS];
  bit             use_sub       [FINGERS];
  bit             use_sub_known [FINGERS];
  logic           use_sub_dut   [FINGERS];
  int             lock_dumps    [FINGERS];
  longint         lock_chips    [FINGERS];
  bit             lock_unlocked [FINGERS];
  dump_expect_t   sub_acc       [FINGERS];
  longint         power_q       [FINGERS] [$];
  longint         sub_power_q   [FINGERS] [$];
  longint         power_checks;
  longint         saturated;
  longint         skips_mid     [FINGERS];
  longint         repeats_mid   [FINGERS];
  longint         settled_checks[FINGERS];
  real            worst_tau     [FINGERS];
  longint         weight_level  [FINGERS];
  bit             weight_have   [FINGERS];

  // Symbol start flags: the index after the last chip taken, and the symbols
  // that the status shows
  bit             start_have    [FINGERS];
  longint         start_next    [FINGERS];
  bit             shown_have    [FINGERS];
  longint         shown_index   [FINGERS];
  longint         shown_symbols [FINGERS];
  longint         shown_starts  [FINGERS];

  // Measurement windows of the S-curve
  bit             measure_on;
  real            meas_tau_sum  [FINGERS];
  real            meas_disc_sum [FINGERS];
  int             meas_count    [FINGERS];
  int             meas_from_dump[FINGERS];

  function automatic int bits_needed(longint x);
    int need = 1;
    while (!(x >= -(longint'(1) << (need - 1)) && x < (longint'(1) << (need - 1)))) need++;
    return need;
  endfunction

  // Discriminator from the documented block scaling, with an exact division
  function automatic real expected_disc(dump_expect_t d, bit dot);
    longint v[6];
    longint nv[6];
    int width = 1;
    int shift;
    real pe, pp, pl, num, den, ratio;
    v[0] = d.e_re;
    v[1] = d.e_im;
    v[2] = d.p_re;
    v[3] = d.p_im;
    v[4] = d.l_re;
    v[5] = d.l_im;
    for (int i = 0; i < 6; i++) if (bits_needed(v[i]) > width) width = bits_needed(v[i]);
    shift = (width > 15) ? width - 15 : 0;
    for (int i = 0; i < 6; i++) nv[i] = v[i] >>> shift;
    pe = real'(nv[0] * nv[0] + nv[1] * nv[1]);
    pp = real'(nv[2] * nv[2] + nv[3] * nv[3]);
    pl = real'(nv[4] * nv[4] + nv[5] * nv[5]);
    if (dot) begin
      num = real'((nv[0] - nv[4]) * nv[2] + (nv[1] - nv[5]) * nv[3]);
      den = pp;
    end else begin
      num = pe - pl;
      den = pe + pl;
    end
    if (den == 0.0) return 0.0;
    ratio = num / den;
    if (ratio > 2.0) ratio = 2.0;
    if (ratio < -2.0) ratio = -2.0;
    return ratio * 65536.0;
  endfunction

  // Weight of a dump in the loop by its documented steps, as a shift of both gains
  function automatic int loop_weight(int f, dump_expect_t d);
    longint abs_re = (d.p_re < 0) ? -d.p_re : d.p_re;
    longint abs_im = (d.p_im < 0) ? -d.p_im : d.p_im;
    longint larger = (abs_re > abs_im) ? abs_re : abs_im;
    longint smaller = (abs_re > abs_im) ? abs_im : abs_re;
    longint magnitude = larger + smaller / 2;
    longint thresh;
    int below = 0;
    if (d.locked) return 0;
    if (!weight_have[f]) begin
      weight_have[f]  = 1'b1;
      weight_level[f] = magnitude;
      return 0;
    end
    thresh = weight_level[f] - weight_level[f] / 4;
    for (int j = 0; j < 4; j++) if (magnitude < thresh / (longint'(1) << j)) below++;
    weight_level[f] += floor_div(magnitude - weight_level[f], (below == 0) ? 16 : 64);
    return 2 * below;
  endfunction

  // Compute the dump power per chip c of the lock detector by its documented steps
  function automatic longint expected_power(dump_expect_t d);
    int width = bits_needed(d.p_re);
    int lead = 0;
    int exponent;
    longint norm_re, norm_im, high, fraction, divisor, reciprocal, power;
    if (bits_needed(d.p_im) > width) width = bits_needed(d.p_im);
    norm_re = (width <= 16) ? d.p_re <<< (16 - width) : d.p_re >>> (width - 16);
    norm_im = (width <= 16) ? d.p_im <<< (16 - width) : d.p_im >>> (width - 16);
    high = (norm_re * norm_re + norm_im * norm_im) >> 16;

    // Look up 1/n from the seven bits under the leading one of n
    for (int b = 0; b < SF_W; b++) if ((d.chips >> b) & 1) lead = b;
    fraction = (lead >= 7) ? (d.chips >> (lead - 7)) & 127 : (d.chips << (7 - lead)) & 127;
    divisor = fraction + 128;
    reciprocal = ((longint'(1) << 23) + divisor) / (2 * divisor);

    // Shift to squared sample units and saturate
    exponent = lead - 2 * width + 31;
    power = (exponent < 0) ? (high * reciprocal) << (-exponent) : (high * reciprocal) >> exponent;
    return (power > (1 << 24) - 1) ? (1 << 24) - 1 : power;
  endfunction

  function automatic longint wide_shift(longint value, int left, int right);
    return (value <<< left) >>> right;
  endfunction

  function automatic longint sat12(longint v);
    if (v > 2047) return 2047;
    if (v < -2048) return -2048;
    return v;
  endfunction


  // Stimulus changes on the falling edge so the rising edge samples it cleanly
  task automatic send_assign(int f, longint start, longint phase, longint freq, longint k0);
    finger_cmd_t c = '0;
    c.assign_valid = 1'b1;
    c.finger       = FINGER_W'(f);
    c.start_index  = INDEX_W'(start);
    c.nco_phase    = PHASE_W'(phase);
    c.nco_freq     = PHASE_W'(freq);
    @(negedge clk);
    cmd              = c;
    gen_set[f]       = 1'b1;
    gen_set_value[f] = k0;
    @(negedge clk);
    cmd        = '0;
    gen_set[f] = 1'b0;
    $display("[%0d] assign finger %0d: chip %0d start %0d phase 0x%08h freq 0x%08h", cycle, f, k0,
             start, phase, freq);
  endtask

  task automatic assign_finger(int f, longint k0, real error_chips, longint freq);
    real    point = chip_centre(k0) + error_chips * chip_time;
    longint start = longint'($ceil(point));
    longint phase = longint'($floor((real'(start) - point) * 2147483648.0 + 0.5));
    if (phase >= TWO_32) phase = TWO_32 - 1;
    send_assign(f, start, phase, freq, k0);
  endtask

  task automatic release_finger(int f);
    finger_cmd_t c = '0;
    c.release_valid = 1'b1;
    c.finger        = FINGER_W'(f);
    @(negedge clk);
    cmd = c;
    @(negedge clk);
    cmd = '0;
    $display("[%0d] release finger %0d", cycle, f);
  endtask

  task automatic nudge(int f, int step);
    @(negedge clk);
    ctrl.nudge_valid  = 1'b1;
    ctrl.nudge_finger = FINGER_W'(f);
    ctrl.nudge_step   = 8'(step);
    @(negedge clk);
    ctrl.nudge_valid = 1'b0;
  endtask

  function automatic longint future_chip(longint margin);
    return longint'($ceil((real'(next_index + margin) - first_chip) / chip_time));
  endfunction

  function automatic longint nominal_freq(real offset_ppm);
    return longint'($floor(2147483648.0 * (1.0 + offset_ppm * 1.0e-6) + 0.5));
  endfunction

  task automatic wait_samples(longint count);
    longint target = next_index + count;
    while (next_index < target && next_index < total_samples) @(posedge clk);
  endtask

  task automatic wait_dumps_to(int f, int target);
    while (dumps_seen[f] < target && next_index < total_samples) @(posedge clk);
    if (dumps_seen[f] < target) fail($sformatf("finger %0d ran out of samples", f));
  endtask

  // Scoreboard of one finger, run at the end of every cycle
  task automatic score(int f);
    bit kill = nco[f].arm || nco[f].stop;
    bit command = (cmd.assign_valid || cmd.release_valid) && (cmd.finger == FINGER_W'(f));
    bit take;
    bit arm_seen = 1'b0;

    // Process the sample presented last cycle
    if (model[f].held) begin
      if (!kill) model_sample(f, model[f].held_n, model[f].held_cycle);
      model[f].held = 1'b0;
    end

    // Apply this cycle's NCO controls
    if (nco[f].arm) begin
      flush_events(f, cycle);
      model[f].waiting     = 1'b1;
      model[f].running     = 1'b0;
      model[f].start_index = longint'(nco[f].start_index);
      model[f].start_phase = longint'(nco[f].start_phase);
      model[f].freq        = longint'(nco[f].freq);
      model[f].phase       = 0;
      step_value_q[f].delete();
      step_from_q[f].delete();
      model[f].nudge_left = 0;
      arm_seen            = 1'b1;
      armed_index[f]      = longint'(nco[f].start_index);
      armed_phase[f]      = longint'(nco[f].start_phase);
    end else if (nco[f].stop) begin
      flush_events(f, cycle);
      model[f].waiting = 1'b0;
      model[f].running = 1'b0;
      step_value_q[f].delete();
      step_from_q[f].delete();
      model[f].nudge_left = 0;
    end else begin
      if (nco[f].freq_valid) model[f].freq = longint'(nco[f].freq);
      if (nco[f].step && (model[f].waiting || model[f].running)) begin
        if (step_value_q[f].size() >= 2) begin
          longint merged = step_value_q[f][$] + longint'(signed'(nco[f].phase_step));
          if (merged > STEP_LIMIT) merged = STEP_LIMIT;
          if (merged < -STEP_LIMIT) merged = -STEP_LIMIT;
          step_value_q[f][$] = merged;
          merges++;
        end else begin
          step_value_q[f].push_back(longint'(signed'(nco[f].phase_step)));
          step_from_q[f].push_back(cycle + 1);
        end
      end
      if (ctrl.nudge_valid && ctrl.nudge_finger == FINGER_W'(f) &&
              (model[f].waiting || model[f].running)) begin
        model[f].nudge_left += int'(ctrl.nudge_step);
        model[f].nudge_from = cycle + 1;
      end
    end

    // Hold this cycle's sample
    if (in_valid) begin
      model[f].held       = 1'b1;
      model[f].held_n     = longint'(in_index);
      model[f].held_cycle = cycle;
      for (int i = chip_q[f].size() - 1; i >= 0; i--) begin
        if (chip_q[f][i].n == longint'(in_index) - 3) begin
          chip_q[f][i].strobe_cycle = cycle + STROBE_LATENCY;
          break;
        end
      end
    end

    // Check strobes against the model
    if (taps[f].strobe) begin
      longint n = longint'(taps[f].index);
      int fine = int'(taps[f].fine);
      int el = (int'(cfg.el_offset) > 32) ? 32 : int'(cfg.el_offset);
      real point = real'(n) - real'(fine) / 32.0;
      checks++;
      if (chip_q[f].size() == 0) begin
        fail($sformatf("finger %0d unexpected strobe index %0d", f, n));
      end else begin
        chip_event_t ev = chip_q[f].pop_front();
        if (ev.n != n || ev.fine != fine || ev.strobe_cycle != cycle)
          fail($sformatf(
               "finger %0d strobe index %0d fine %0d at %0d, model %0d fine %0d at %0d",
               f,
               n,
               fine,
               cycle,
               ev.n,
               ev.fine,
               ev.strobe_cycle
               ));
      end

      // Check the arm point
      if (first_after_arm[f]) begin
        real target = real'(armed_index[f]) - real'(armed_phase[f]) / 2147483648.0;
        checks++;
        if (!(point >= target && point < target + 1.0 / 32.0))
          fail($sformatf("finger %0d first prompt point %f, armed %f", f, point, target));
        first_after_arm[f] = 1'b0;
      end

      // Compare the taps with the exact cubic
      for (int t = 0; t < 3; t++) begin
        real at = point + real'((t - 1) * el) / 32.0;
        sample_t got = (t == 0) ? taps[f].early : (t == 1) ? taps[f].prompt : taps[f].late;
        real exp_re = lagrange(at, 1'b0);
        real exp_im = lagrange(at, 1'b1);
        if (exp_re > 2047.0) exp_re = 2047.0;
        if (exp_re < -2048.0) exp_re = -2048.0;
        if (exp_im > 2047.0) exp_im = 2047.0;
        if (exp_im < -2048.0) exp_im = -2048.0;
        checks++;
        if ((real'(got.re) - exp_re > TAP_BOUND) || (exp_re - real'(got.re) > TAP_BOUND) ||
                (real'(got.im) - exp_im > TAP_BOUND) || (exp_im - real'(got.im) > TAP_BOUND))
          fail($sformatf(
               "finger %0d tap %0d at %f: got (%0d,%0d) exact (%f,%f)",
               f,
               t,
               at,
               longint'(got.re),
               longint'(got.im),
               exp_re,
               exp_im
               ));
      end

      // Compare the prompt point with the transmitted chip
      if (!random_data && active[f] && !truth_off[f]) begin
        real tau = (point - chip_centre(gen_k[f])) / chip_time;
        checks++;
        if (tau >= chip_limit || tau < -chip_limit)
          fail($sformatf(
               "finger %0d chip %0d lost or doubled, timing error %f chip", f, gen_k[f], tau));
        if (strobes[f] == 0)
          first_point_k[f] = longint'($floor((point - first_chip) / chip_time + 0.5));
        last_point_k[f] = longint'($floor((point - first_chip) / chip_time + 0.5));
        if (next_index > settle_sample) begin
          settled_checks[f]++;
          if (tau > worst_tau[f] || -tau > worst_tau[f]) worst_tau[f] = (tau > 0) ? tau : -tau;
          if (tau > settle_tau_limit || -tau > settle_tau_limit)
            fail($sformatf("finger %0d timing error %f chip after settling", f, tau));
        end
        acc[f].tau_sum += tau;
        acc[f].tau_count++;
      end
      if (active[f] && strobes[f] > 0) begin
        longint gap = n - last_strobe_n[f];
        if (acc[f].chips > 0 && gap == 1) skips_mid[f]++;
        if (acc[f].chips > 0 && gap == 3) repeats_mid[f]++;
      end
      if (active[f]) begin
        strobes[f]++;
        last_strobe_n[f] = n;
      end
    end
    if (chip_q[f].size() > 0 && chip_q[f][0].strobe_cycle >= 0 &&
            chip_q[f][0].strobe_cycle < cycle) begin
      fail($sformatf("finger %0d missing strobe for index %0d", f, chip_q[f][0].n));
      void'(chip_q[f].pop_front());
    end

    if (arm_seen) first_after_arm[f] = 1'b1;

    // Take the chip into the finger model. A chip starts a symbol on chip 0
    // and when it is the first taken of the next symbol index.
    take = taps[f].strobe && active[f] && !command;
    if (command) start_have[f] = 1'b0;
    if (take) begin
      wiped_expect_t w;
      status_expect_t s;
      longint sign = code[f].chip ? -1 : 1;
      bit close;
      bit start;
      int sub_limit;
      start = code[f].sym_start || (start_have[f] && longint'(code[f].sym_index) == start_next[f]);
      start_have[f] = 1'b1;
      start_next[f] = pos_mod(longint'(code[f].sym_index) + 1, 64'd1 << SYM_INDEX_W);

      w.due = cycle + WIPED_LATENCY;
      w.value.valid = 1'b1;
      w.value.chip.re = SAMPLE_W'(sat12(sign * longint'(taps[f].prompt.re)));
      w.value.chip.im = SAMPLE_W'(sat12(sign * longint'(taps[f].prompt.im)));
      w.value.sym_start = start;
      w.value.sym_mid = code[f].sym_mid;
      w.value.chip_in_sym = code[f].chip_in_sym;
      w.value.sym_index = code[f].sym_index;
      wiped_q[f].push_back(w);

      s.due         = cycle + 1;
      s.chip_index  = longint'(taps[f].index);
      s.code_phase  = longint'(code[f].epoch);
      s.fine        = int'(taps[f].fine);
      s.sym_start   = start;
      s.chip_in_sym = longint'(code[f].chip_in_sym);
      s.sym_index   = longint'(code[f].sym_index);
      status_q[f].push_back(s);

      close = acc[f].chips != 0 && ((symbol_locked ? start :
              (acc[f].chips >= int'(cfg.dump_chips))) || acc[f].chips == MAX_DUMP_CHIPS);

      // Close a sub-dump at every dump end and, before symbol lock, at half a dump (at least
      // 4 chips) or half a symbol
      sub_limit = sub_dump_limit();
      if (close || (!symbol_locked && sub_acc[f].chips >= sub_limit)) begin
        sub_acc[f].chips = close ? acc[f].chips : int'(cfg.dump_chips);
        acc[f].sub_sum += (real'(sub_acc[f].p_re) * real'(sub_acc[f].p_re) +
                           real'(sub_acc[f].p_im) * real'(sub_acc[f].p_im)) / real'(sub_acc[f].chips);
        if (test_name == "lock") sub_power_q[f].push_back(expected_power(sub_acc[f]));
        sub_acc[f] = '{default: 0};
      end
      sub_acc[f].p_re += sat12(sign * longint'(taps[f].prompt.re));
      sub_acc[f].p_im += sat12(sign * longint'(taps[f].prompt.im));
      sub_acc[f].chips++;

      if (close) begin
        acc[f].due     = cycle + DUMP_LATENCY;
        acc[f].aligned = start;
        acc[f].locked  = symbol_locked;
        acc[f].index   = dumps_seen[f] + dump_q[f].size();
        if (!symbol_locked && acc[f].chips != int'(cfg.dump_chips))
          fail($sformatf("finger %0d dump of %0d chips", f, acc[f].chips));
        dump_q[f].push_back(acc[f]);
        acc[f] = '{default: 0};
      end
      acc[f].e_re += sat12(sign * longint'(taps[f].early.re));
      acc[f].e_im += sat12(sign * longint'(taps[f].early.im));
      acc[f].p_re += sat12(sign * longint'(taps[f].prompt.re));
      acc[f].p_im += sat12(sign * longint'(taps[f].prompt.im));
      acc[f].l_re += sat12(sign * longint'(taps[f].late.re));
      acc[f].l_im += sat12(sign * longint'(taps[f].late.im));
      acc[f].chips++;
    end

    // Check the wiped chip
    if (wiped[f].valid) begin
      checks++;
      if (wiped_q[f].size() == 0) begin
        fail($sformatf("finger %0d unexpected wiped chip", f));
      end else begin
        wiped_expect_t w = wiped_q[f].pop_front();
        if (w.due != cycle || w.value != wiped[f])
          fail($sformatf(
               "finger %0d wiped chip %h due %0d, expected %h", f, wiped[f], w.due, w.value));
      end
    end

    // Check the chip status
    if (status_q[f].size() > 0 && status_q[f][0].due == cycle) begin
      status_expect_t s = status_q[f].pop_front();
      checks++;
      if (!status[f].chip_valid || longint'(status[f].chip_index) != s.chip_index ||
              longint'(status[f].code_phase) != s.code_phase || int'(status[f].fine) != s.fine ||
              status[f].sym_start != s.sym_start ||
              longint'(status[f].chip_in_sym) != s.chip_in_sym ||
              longint'(status[f].sym_index) != s.sym_index)
        fail($sformatf("finger %0d chip status mismatch", f));
    end else if (status[f].chip_valid) begin
      fail($sformatf("finger %0d unexpected chip_valid", f));
    end

    // Every symbol that follows the one before must begin with a start flag.
    // The status runs a cycle behind, so the chips of two cycles around a
    // command start afresh.
    if (command || command_last[f] || !status[f].active) shown_have[f] = 1'b0;
    if (status[f].chip_valid && status[f].active) begin
      if (shown_have[f] && longint'(status[f].sym_index) == pos_mod(
              shown_index[f] + 1, 64'd1 << SYM_INDEX_W
          )) begin
        shown_symbols[f]++;
        if (status[f].sym_start) shown_starts[f]++;
        checks++;
        if (!status[f].sym_start)
          fail($sformatf(
               "finger %0d symbol %0d begins at chip %0d without a start flag",
               f,
               status[f].sym_index,
               status[f].chip_in_sym
               ));
      end
      shown_have[f]  = 1'b1;
      shown_index[f] = longint'(status[f].sym_index);
    end

    // Check the prompt dump
    if (dump[f].valid) begin
      checks++;
      if (dump_q[f].size() == 0) begin
        fail($sformatf("finger %0d unexpected dump", f));
      end else begin
        dump_expect_t d = dump_q[f].pop_front();
        disc_expect_t q;
        if (d.due != cycle || longint'(dump[f].re) != d.p_re ||
                longint'(dump[f].im) != d.p_im || dump[f].sym_aligned != d.aligned)
          fail($sformatf(
               "finger %0d dump (%0d,%0d,%0d) due %0d, expected (%0d,%0d,%0d)",
               f,
               longint'(dump[f].re),
               longint'(dump[f].im),
               dump[f].sym_aligned,
               d.due,
               d.p_re,
               d.p_im,
               d.aligned
               ));
        q.due   = cycle + DISC_LATENCY;
        q.dump  = d;
        q.shift = loop_weight(f, d);
        disc_q[f].push_back(q);
        if (test_name == "lock") power_q[f].push_back(expected_power(d));

        // Run the lock test model on both sums, choosing as the previous test did. Before
        // symbol lock a test also covers LOCK_TEST_CHIPS chips, counted as dump_chips per dump,
        // and after it LOCK_SYMBOL_TEST_CHIPS, counted as sf per dump. The sub-dump threshold
        // drops a tier for 16 and for 64 sub-dump lengths covered. A symbol-locked test that
        // holds or follows a dump from before symbol lock holds on a miss, and so does a test
        // before symbol lock whose sub-dumps are shorter than 4 chips.
        lock_sum[f] += (real'(d.p_re) * real'(d.p_re) + real'(d.p_im) * real'(d.p_im)) /
                real'(d.chips);
        lock_sub_sum[f] += d.sub_sum;
        lock_dumps[f]++;
        lock_chips[f] += d.locked ? longint'(cfg.sf) : longint'(cfg.dump_chips);
        if (lock_dumps[f] >= ((cfg.lock_dwell == 0) ? 1 : int'(cfg.lock_dwell)) &&
            lock_chips[f] >= (d.locked ? LOCK_SYMBOL_TEST_CHIPS : LOCK_TEST_CHIPS)) begin
          real unit = real'(cfg.lock_thresh) / 256.0;
          real sub_unit = unit;
          real thresh;
          real sub_thresh;
          real tested_thresh;
          real other_thresh;
          real tested;
          real other;
          real larger;
          real floor;
          bit tested_near;
          bit other_near;
          bit held = (d.locked && lock_unlocked[f]) || (!d.locked && sub_dump_limit() < 4);
          lock_expect_t l;
          if (!d.locked && unit > 1.0) begin
            if (lock_chips[f] >= 64 * longint'(sub_dump_limit()))
              sub_unit = 1.0 + (unit - 1.0) / 4.0;
            else if (lock_chips[f] >= 16 * longint'(sub_dump_limit()))
              sub_unit = 1.0 + (unit - 1.0) / 2.0;
          end
          thresh = unit * 256.0 * real'(cfg.agc_target) * real'(lock_dumps[f]);
          sub_thresh = sub_unit * 256.0 * real'(cfg.agc_target) * real'(lock_dumps[f]);
          if (!use_sub_known[f]) use_sub[f] = use_sub_dut[f];
          tested = use_sub[f] ? lock_sub_sum[f] : lock_sum[f];
          other = use_sub[f] ? lock_sum[f] : lock_sub_sum[f];
          tested_thresh = use_sub[f] ? sub_thresh : thresh;
          other_thresh = use_sub[f] ? thresh : sub_thresh;

          // Accept every outcome that a sum within the margin of the threshold allows
          tested_near = (tested > tested_thresh * (1.0 - LOCK_MARGIN)) &&
              (tested < tested_thresh * (1.0 + LOCK_MARGIN));
          other_near = (other > other_thresh * (1.0 - LOCK_MARGIN)) &&
              (other < other_thresh * (1.0 + LOCK_MARGIN));
          l.due = cycle + LOCK_LATENCY;
          l.count =
              lock_outcome(lock_count[f], tested >= tested_thresh, (other >= other_thresh) || held);
          l.lowest = lock_outcome(
              lock_count[f],
              (tested >= tested_thresh) && !tested_near,
              ((other >= other_thresh) && !other_near) || held
          );
          l.highest = lock_outcome(
              lock_count[f],
              (tested >= tested_thresh) || tested_near,
              (other >= other_thresh) || other_near || held
          );

          // Mark a miss that lowers the count with both sums below the AGC target power as faint
          floor = 256.0 * real'(cfg.agc_target) * real'(lock_dumps[f]);
          l.faint = (tested < tested_thresh) && (other < other_thresh) && !held &&
              (lock_sum[f] < floor) && (lock_sub_sum[f] < floor);
          l.faint_known = (l.lowest == l.highest) &&
              ((lock_sum[f] - floor > LOCK_MARGIN * floor) ||
               (floor - lock_sum[f] > LOCK_MARGIN * floor)) &&
              ((lock_sub_sum[f] - floor > LOCK_MARGIN * floor) ||
               (floor - lock_sub_sum[f] > LOCK_MARGIN * floor));
          lock_q[f].push_back(l);
          lock_count[f] = l.count;

          // Choose the next test's sum, or take the design's choice when the two sums are too close
          larger = (lock_sub_sum[f] > lock_sum[f]) ? lock_sub_sum[f] : lock_sum[f];
          use_sub[f] = lock_sub_sum[f] > lock_sum[f];
          use_sub_known[f] = (lock_sub_sum[f] - lock_sum[f] > LOCK_MARGIN * larger) ||
              (lock_sum[f] - lock_sub_sum[f] > LOCK_MARGIN * larger);
          lock_sum[f] = 0.0;
          lock_sub_sum[f] = 0.0;
          lock_dumps[f] = 0;
          lock_chips[f] = 0;
          lock_unlocked[f] = !d.locked;
        end else begin
          lock_unlocked[f] |= !d.locked;
        end
        dumps_seen[f]++;
      end
    end

    // Check the discriminator and the loop filter
    if (disc_q[f].size() > 0 && disc_q[f][0].due == cycle) begin
      disc_expect_t q = disc_q[f].pop_front();
      real wanted = expected_disc(q.dump, cfg.dot_disc);
      real got = real'(status[f].disc);
      real tol = DISC_REL_TOL * ((wanted > 0) ? wanted : -wanted) + DISC_ABS_TOL;
      checks++;
      if (got - wanted > tol || wanted - got > tol)
        fail($sformatf("finger %0d disc %0d, expected %f", f, status[f].disc, wanted));
      if (measure_on && q.dump.index >= meas_from_dump[f] && q.dump.tau_count > 0) begin
        meas_tau_sum[f] += q.dump.tau_sum / real'(q.dump.tau_count);
        meas_disc_sum[f] += got;
        meas_count[f]++;
      end

      // Step from the proportional path
      checks++;
      if (cfg.dll_k1 != 0 && active[f] && !command) begin
        longint step = wide_shift(longint'(status[f].disc), 16, int'(cfg.dll_k1) + q.shift);
        if (step > STEP_LIMIT) step = STEP_LIMIT;
        if (step < -STEP_LIMIT) step = -STEP_LIMIT;
        if (!nco[f].step || longint'(signed'(nco[f].phase_step)) != step)
          fail($sformatf(
               "finger %0d step %0d (valid %0d), expected %0d",
               f,
               signed'(nco[f].phase_step),
               nco[f].step,
               step
               ));
      end else if (nco[f].step) begin
        fail($sformatf("finger %0d step with the proportional path off", f));
      end

      // Frequency from the integral path
      if (cfg.dll_k2 != 0 && active[f] && !command) begin
        freq_expect_t e;
        corr[f] += wide_shift(longint'(status[f].disc), 11, int'(cfg.dll_k2) + q.shift);
        if (corr[f] > CORR_LIMIT) corr[f] = CORR_LIMIT;
        if (corr[f] < -CORR_LIMIT) corr[f] = -CORR_LIMIT;
        e.due  = cycle + FREQ_LATENCY - DISC_LATENCY;
        e.freq = pos_mod(base_freq[f] + corr[f], TWO_32);
        freq_q[f].push_back(e);
      end
    end else if (nco[f].step) begin
      fail($sformatf("finger %0d step without a discriminator output", f));
    end
    if (nco[f].freq_valid) begin
      checks++;
      if (freq_q[f].size() == 0 || freq_q[f][0].due != cycle) begin
        fail($sformatf("finger %0d unexpected frequency update", f));
      end else begin
        freq_expect_t e = freq_q[f].pop_front();
        if (longint'(nco[f].freq) != e.freq)
          fail($sformatf("finger %0d frequency 0x%08h, expected 0x%08h", f, nco[f].freq, e.freq));
      end
    end

    // Check the lock counter
    if (lock_q[f].size() > 0 && lock_q[f][0].due == cycle) begin
      lock_expect_t l = lock_q[f].pop_front();
      int got = int'(status[f].lock_count);
      checks++;
      if (got != l.count && got >= l.lowest && got <= l.highest) begin
        lock_count[f] = got;
      end else if (got != l.count) begin
        fail($sformatf("finger %0d lock count %0d, expected %0d", f, got, l.count));
        lock_count[f] = got;
      end
      if (status[f].locked != (got != 0)) fail($sformatf("finger %0d locked flag", f));
      if (l.faint_known) begin
        checks++;
        faint_checks += l.faint;
        if (status[f].lock_faint != l.faint)
          fail($sformatf("finger %0d faint flag %0b, expected the other", f, status[f].lock_faint));
      end
    end

    // Track the assignment
    if (command && cmd.assign_valid) begin
      active[f]        = 1'b1;
      acc[f]           = '{default: 0};
      base_freq[f]     = longint'(cmd.nco_freq);
      corr[f]          = 0;
      weight_have[f]   = 1'b0;
      lock_count[f]    = (int'(cfg.lock_max) + 1) / 2;
      lock_sum[f]      = 0.0;
      lock_sub_sum[f]  = 0.0;
      use_sub[f]       = 1'b0;
      use_sub_known[f] = 1'b1;
      sub_acc[f]       = '{default: 0};
      sub_power_q[f].delete();
      lock_dumps[f] = 0;
      lock_chips[f] = 0;
      lock_unlocked[f] = 1'b0;
      strobes[f]    = 0;
      dumps_seen[f] += dump_q[f].size();
      dump_q[f].delete();
      disc_q[f].delete();
      freq_q[f].delete();
      lock_q[f].delete();
    end else if (command && cmd.release_valid) begin
      active[f]      = 1'b0;
      weight_have[f] = 1'b0;
      lock_count[f]  = 0;
      sub_acc[f]     = '{default: 0};
      sub_power_q[f].delete();
      dumps_seen[f] += dump_q[f].size();
      dump_q[f].delete();
      disc_q[f].delete();
      freq_q[f].delete();
      lock_q[f].delete();
    end
  endtask

  bit command_last[FINGERS];
  int reset_cycles = 0;

  // Check that every output is quiet during reset
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles >= 2) begin
        for (int f = 0; f < FINGERS; f++) begin
          checks++;
          if (taps[f].strobe || wiped[f].valid || dump[f].valid || status[f].active ||
              status[f].chip_valid || status[f].lock_count != 0 || nco[f].step || nco[f].freq_valid)
            fail($sformatf("finger %0d output active during reset", f));
        end
      end
    end else begin
      reset_cycles = 0;
    end
  end

  task automatic clear_models();
    for (int f = 0; f < FINGERS; f++) begin
      model[f] = '{default: 0};
      chip_q[f].delete();
      step_value_q[f].delete();
      step_from_q[f].delete();
      wiped_q[f].delete();
      dump_q[f].delete();
      status_q[f].delete();
      disc_q[f].delete();
      freq_q[f].delete();
      lock_q[f].delete();
      acc[f]           = '{default: 0};
      sub_acc[f]       = '{default: 0};
      active[f]        = 1'b0;
      lock_count[f]    = 0;
      lock_sum[f]      = 0.0;
      lock_sub_sum[f]  = 0.0;
      use_sub[f]       = 1'b0;
      use_sub_known[f] = 1'b1;
      lock_dumps[f]    = 0;
      lock_chips[f]    = 0;
      lock_unlocked[f] = 1'b0;
      sub_power_q[f].delete();
      strobes[f]         = 0;
      first_after_arm[f] = 1'b0;
      command_last[f]    = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < FINGERS; f++) begin
        // Check the status right after assign and release
        if (command_last[f]) begin
          checks++;
          if (int'(status[f].lock_count) != lock_count[f] || status[f].active != active[f])
            fail($sformatf(
                 "finger %0d status after command: count %0d active %0d",
                 f,
                 status[f].lock_count,
                 status[f].active
                 ));
        end
        score(f);
        command_last[f] = (cmd.assign_valid || cmd.release_valid) && cmd.finger == FINGER_W'(f);
      end
    end
  end

  // Check every per-chip power of the lock detector in the lock test
  for (genvar f = 0; f < FINGERS; f++) begin : g_power
    assign use_sub_dut[f] = g_finger[f].u_finger.u_lock.use_sub_r;

    always @(posedge clk) begin
      if (rst_n && test_name == "lock" && g_finger[f].u_finger.u_lock.u_sub_power.o_valid) begin
        automatic longint got = longint'(g_finger[f].u_finger.u_lock.u_sub_power.o_power);
        checks++;
        if (sub_power_q[f].size() == 0) begin
          fail($sformatf("finger %0d sub-dump power %0d without a sub-dump", f, got));
        end else begin
          automatic longint want = sub_power_q[f].pop_front();
          if (got != want)
            fail($sformatf("finger %0d sub-dump power %0d, expected %0d", f, got, want));
        end
      end
      if (rst_n && test_name == "lock" && g_finger[f].u_finger.u_lock.u_dump_power.o_valid) begin
        automatic longint got = longint'(g_finger[f].u_finger.u_lock.u_dump_power.o_power);
        checks++;
        power_checks++;
        if (power_q[f].size() == 0) begin
          fail($sformatf("finger %0d lock power %0d without a dump", f, got));
        end else begin
          automatic longint want = power_q[f].pop_front();
          if (want == (1 << 24) - 1) saturated++;
          if (got != want) fail($sformatf("finger %0d lock power %0d, expected %0d", f, got, want));
        end
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Configuration common to every test
  task automatic base_config();
    cfg              = '0;
    ctrl             = '0;
    cmd              = '0;
    symbol_locked    = 1'b0;
    cfg.el_offset    = 6'd32;
    cfg.dll_k1       = 5'd4;
    cfg.dll_k2       = 5'd10;
    cfg.lock_max     = 8'd16;
    cfg.dump_chips   = SF_W'(64);
    cfg.lock_dwell   = 8'd4;
    cfg.agc_target   = 16'h2000;
    cfg.lock_thresh  = 16'h01F2;
    cfg.sf           = SF_W'(100);
    sym_len          = 100;
    valid_prob       = 1.0;
    random_data      = 1'b0;
    rect_pulse       = 1'b0;
    ppm              = 0.0;
    amplitude        = 700.0;
    noise_sigma      = 40.0;
    carrier_phase    = 0.7;
    settle_tau_limit = 1.0;
    chip_limit       = 0.5;
    settle_sample    = 64'h7fff_ffff_ffff;
    total_samples    = 40000;
    measure_on       = 1'b0;
  endtask

  task automatic finish_signal();
    chip_time = 2.0 / (1.0 + ppm * 1.0e-6);
    if (!$value$plusargs("first=%f", first_chip)) first_chip = 20.3;
  endtask

  // Tests
  task automatic test_interp();
    int dump_override;
    cfg.dll_k1     = 5'd5;
    cfg.dll_k2     = 5'd11;
    cfg.el_offset  = 6'($urandom_range(30) + 2);
    cfg.dump_chips = SF_W'($urandom_range(60) + 4);
    if ($value$plusargs("dump=%d", dump_override)) cfg.dump_chips = SF_W'(dump_override);
    cfg.dot_disc  = 1'($urandom_range(1));
    random_data   = 1'b1;
    valid_prob    = 0.7;
    pause_prob    = 0.002;
    total_samples = 30000;
    $display("interp: el_offset %0d dump_chips %0d dot %0d", cfg.el_offset, cfg.dump_chips,
             cfg.dot_disc);
    for (int f = 0; f < FINGERS; f++) begin
      real offset = real'(int'($urandom_range(6000)) - 3000);
      assign_finger(f, future_chip(40 + 8 * f), real'($urandom_range(1000)) / 1000.0 - 0.5,
                    nominal_freq(offset));
    end
    wait_samples(10000);
    $display("[%0d] re-arm finger 1 and release finger 2", cycle);
    assign_finger(1, future_chip(30), 0.25, nominal_freq(-1500.0));
    release_finger(2);
    wait_samples(5000);
    assign_finger(2, future_chip(50), -0.4, nominal_freq(2500.0));
    wait_samples(total_samples);
  endtask

  task automatic test_count();
    total_samples    = 150000;
    settle_sample    = 20000;
    settle_tau_limit = 1.0 / 16.0;
    $display("count: %f ppm over %0d samples", ppm, total_samples);
    for (int f = 0; f < FINGERS; f++) begin
      assign_finger(f, future_chip(60 + 20 * f), 0.0, nominal_freq(0.0));
    end
    wait_samples(total_samples / 2);
    @(negedge clk);
    symbol_locked = 1'b1;
    $display("[%0d] symbol timing known", cycle);
    wait_samples(total_samples);
  endtask

  task automatic test_skip();
    total_samples = 60000;
    $display("skip/repeat: %f ppm over %0d samples", ppm, total_samples);
    for (int f = 0; f < FINGERS; f++) begin
      assign_finger(f, future_chip(60 + 20 * f), 0.0, nominal_freq(0.0));
    end
    wait_samples(total_samples);
  endtask

  // Symbol timing steps at SF 4 on chosen chips of the symbol
  longint symbol_steps[3];

  task automatic symbol_step(int f, int chip, int dir);
    int k;
    k = 0;
    @(negedge clk);
    while (int'(code[f].chip_in_sym) != chip && k < 100) begin
      @(negedge clk);
      k++;
    end
    if (k == 100) begin
      fail($sformatf("finger %0d never waits on chip %0d", f, chip));
      return;
    end
    sym_shift[f] += dir;
  endtask

  task automatic test_symstep();
    cfg.sf        = SF_W'(4);
    sym_len       = 4;
    total_samples = 40000;
    $display("symstep: SF 4, steps one chip earlier and later on every chip of the symbol");
    for (int f = 0; f < FINGERS; f++) begin
      assign_finger(f, future_chip(60 + 20 * f), 0.0, nominal_freq(0.0));
    end
    wait_samples(4000);
    @(negedge clk);
    symbol_locked = 1'b1;
    $display("[%0d] symbol timing known", cycle);
    // One chip earlier while the generator waits on chip 0 skips the start chip
    for (int i = 0; i < 48; i++) begin
      int f = i % FINGERS;
      int chip = (i % 3 == 0) ? 0 : (i % 3 == 1) ? 3 : 1;
      int dir = (chip == 0 || i % 2 == 0) ? 1 : -1;
      symbol_step(f, chip, dir);
      if (chip == 0 && dir == 1) symbol_steps[0]++;
      else if (dir == 1) symbol_steps[1]++;
      else symbol_steps[2]++;
      wait_samples(longint'($urandom_range(40, 10)));
    end
    wait_samples(total_samples);
    $display("symstep: %0d steps earlier on chip 0, %0d earlier elsewhere, %0d later",
             symbol_steps[0], symbol_steps[1], symbol_steps[2]);
    checks++;
    if (symbol_steps[0] < 16) fail($sformatf("only %0d steps on chip 0", symbol_steps[0]));
    for (int f = 0; f < FINGERS; f++) begin
      $display("finger %0d: %0d symbols entered, %0d with a start flag", f, shown_symbols[f],
               shown_starts[f]);
      checks++;
      if (shown_symbols[f] < 1000)
        fail($sformatf("finger %0d entered only %0d symbols", f, shown_symbols[f]));
    end
  endtask

  task automatic test_dll();
    total_samples    = 30000;
    noise_sigma      = 60.0;
    settle_sample    = 14000;
    settle_tau_limit = 1.0 / 16.0;
    $display("dll: %s discriminator at %f ppm from 0.3 chip", cfg.dot_disc ? "dot" : "emlp", ppm);
    for (int f = 0; f < FINGERS; f++) begin
      assign_finger(f, future_chip(60 + 20 * f), (f % 2 == 0) ? 0.3 : -0.3, nominal_freq(0.0));
    end
    wait_samples(total_samples);
  endtask

  task automatic test_arm();
    longint k;
    total_samples  = 30000;
    valid_prob     = 0.8;
    cfg.lock_dwell = 8'd2;
    cfg.lock_max   = 8'd6;
    $display("arm: start points, re-arm, release and lock");
    for (int f = 0; f < FINGERS; f++) begin
      k = future_chip(40 + 30 * f);
      assign_finger(f, k, real'(int'($urandom_range(900)) - 450) / 1000.0, nominal_freq(0.0));
    end
    wait_samples(3000);

    // Re-arm a running finger at a new point
    assign_finger(0, future_chip(100), 0.0, nominal_freq(0.0));
    wait_samples(2000);

    // Release one finger and check it stays silent
    release_finger(1);
    wait_samples(2000);
    assign_finger(1, future_chip(20), 0.2, nominal_freq(0.0));

    // Put one finger on the wrong code phase so it loses lock
    k = future_chip(60);
    truth_off[3] = 1'b1;
    send_assign(3, longint'($ceil(chip_centre(k))), 0, nominal_freq(0.0), k + 37);
    $display("[%0d] finger 3 is on the wrong code phase", cycle);
    wait_samples(12000);
    if (status[3].locked || status[3].lock_count != 0)
      fail($sformatf(
           "finger 3 still locked on the wrong code phase (count %0d)", status[3].lock_count));
    if (!status[1].locked || status[1].lock_count != cfg.lock_max)
      fail($sformatf("finger 1 not at the lock ceiling (count %0d)", status[1].lock_count));
    checks += 2;
    wait_samples(total_samples);
  endtask

  task automatic test_reset();
    total_samples = 40000;
    $display("reset: in mid-traffic, then a sample in the first cycle after it");
    for (int f = 0; f < FINGERS; f++) begin
      assign_finger(f, future_chip(60 + 20 * f), 0.1, nominal_freq(0.0));
    end
    wait_samples(8000);

    // Reset with chips, dumps and steps in flight
    @(negedge clk);
    rst_n = 1'b0;
    $display("[%0d] reset asserted", cycle);
    repeat (6) @(negedge clk);
    clear_models();
    in_valid   = 1'b0;
    next_index = 0;
    rst_n      = 1'b1;
    $display("[%0d] reset released, sample 0 follows at once", cycle);

    // Take a chip whose early tap reaches back to sample 0
    assign_finger(0, -9, 0.0, nominal_freq(0.0));
    wait_samples(200);
    for (int f = 1; f < FINGERS; f++) begin
      assign_finger(f, future_chip(60 + 20 * f), -0.2, nominal_freq(0.0));
    end
    wait_samples(20000);
  endtask

  // Test the lock detector power on random or code data, one assignment per finger
  task automatic test_lock();
    int dump_override;
    power_checks   = 0;
    saturated      = 0;
    cfg.dll_k1     = 5'd5;
    cfg.dll_k2     = 5'd11;
    cfg.el_offset  = 6'($urandom_range(30) + 2);
    cfg.dump_chips = SF_W'($urandom_range(300) + 4);
    if ($value$plusargs("dump=%d", dump_override)) cfg.dump_chips = SF_W'(dump_override);
    random_data   = $test$plusargs("random");
    valid_prob    = 0.8;
    total_samples = 40000;

    // Start code data below the saturation of c at 2^24 and end it far above
    if (!random_data) amplitude = 100.0;
    if (random_data) $display("lock: dump_chips %0d, random data", cfg.dump_chips);
    else $display("lock: dump_chips %0d, code data", cfg.dump_chips);
    for (int f = 0; f < FINGERS; f++) begin
      assign_finger(f, future_chip(40 + 8 * f), 0.0, nominal_freq(0.0));
    end
    if (!random_data) begin
      wait_samples(total_samples / 2);
      amplitude = 700.0;
    end
    wait_samples(total_samples);

    // Let the last dumps through the lock pipeline
    repeat (40) @(posedge clk);
    for (int f = 0; f < FINGERS; f++) begin
      checks++;
      if (power_q[f].size() != 0)
        fail($sformatf("finger %0d: %0d dumps never reached the lock test", f, power_q[f].size()));
    end
    $display("lock: %0d per-chip powers compared, %0d of them saturated", power_checks, saturated);
    checks++;
    if (power_checks < 4 * FINGERS) fail($sformatf("only %0d lock powers compared", power_checks));
    checks++;
    if (!random_data && (saturated == 0 || saturated == power_checks))
      fail("code data must give both saturated and unsaturated lock powers");
  endtask

  // Reset lock values at -10 dB chip SNR, three fingers on the path and one on a wrong code phase
  task automatic test_floor();
    longint k;
    int lowest[FINGERS];
    bit reached_zero;
    total_samples  = 40000;
    amplitude      = 200.0;
    noise_sigma    = 447.0;
    cfg.dll_k1     = 5'd0;
    cfg.dll_k2     = 5'd0;
    cfg.agc_target = 16'($rtoi((amplitude * amplitude + 2.0 * noise_sigma * noise_sigma) / 256.0));
    $display("floor: amplitude %0.1f, noise %0.1f per rail, AGC target 0x%04h, LOCK.THRESH 0x%04h",
             amplitude, noise_sigma, cfg.agc_target, cfg.lock_thresh);
    for (int f = 0; f < FINGERS - 1; f++) begin
      assign_finger(f, future_chip(40 + 30 * f), 0.0, nominal_freq(0.0));
    end
    k = future_chip(60);
    truth_off[FINGERS-1] = 1'b1;
    send_assign(FINGERS - 1, longint'($ceil(chip_centre(k))), 0, nominal_freq(0.0), k + 37);
    wait_samples(400);

    // Follow every counter until the samples run out
    foreach (lowest[f]) lowest[f] = int'(cfg.lock_max);
    reached_zero = 1'b0;
    while (next_index < total_samples - 100) begin
      @(posedge clk);
      for (int f = 0; f < FINGERS - 1; f++) begin
        if (int'(status[f].lock_count) < lowest[f]) lowest[f] = int'(status[f].lock_count);
      end
      if (status[FINGERS-1].lock_count == 0) reached_zero = 1'b1;
    end

    // Check the path fingers held lock and the wrong phase lost it
    for (int f = 0; f < FINGERS - 1; f++) begin
      $display("floor: finger %0d lowest count %0d, last %0d", f, lowest[f], status[f].lock_count);
      checks += 2;
      if (lowest[f] == 0) fail($sformatf("finger %0d on the path lost lock", f));
      if (status[f].lock_count != cfg.lock_max)
        fail($sformatf("finger %0d not at the lock ceiling (count %0d)", f, status[f].lock_count));
    end
    $display("floor: wrong phase reached 0: %0d", reached_zero);
    checks++;
    if (!reached_zero) fail("finger on the wrong code phase never lost lock");
  endtask

  // A steady path at 10 dB chip SNR with a phase change every symbol before symbol lock, one
  // dump per lock test, SF 16, 16-chip dumps and a counter ceiling of 2 unless +sf, +dump and
  // +lock_max set them. With +lock_at symbol timing becomes known after that many samples, and
  // the path fingers are followed only before it unless +after_lock=1. With +dll=1 the DLL runs
  // at the reset gains, the phase holds for +preamble chips and then changes on +uw symbols
  // before random data, the path fingers start half a symbol and one chip either side of it into
  // a symbol, and every prompt point must stay within a quarter chip of the truth.
  task automatic test_phase();
    longint k;
    int lowest[FINGERS];
    int lock_max;
    int sf;
    int dump_chips;
    int lock_at;
    int after_lock;
    int dll;
    int preamble;
    int uw;
    int offset;
    bit reached_zero;
    bit zero_before_lock;
    total_samples = 40000;
    amplitude     = 700.0;
    noise_sigma   = amplitude / $sqrt(20.0);
    if (!$value$plusargs("sf=%d", sf)) sf = 16;
    if (!$value$plusargs("dump=%d", dump_chips)) dump_chips = 16;
    if (!$value$plusargs("lock_at=%d", lock_at)) lock_at = 0;
    if (!$value$plusargs("after_lock=%d", after_lock)) after_lock = 0;
    if (!$value$plusargs("dll=%d", dll)) dll = 0;
    if (!$value$plusargs("preamble=%d", preamble)) preamble = 0;
    if (!$value$plusargs("uw=%d", uw)) uw = 0;
    flip_chips     = sf;
    sym_len        = sf;
    cfg.sf         = SF_W'(sf);
    cfg.dump_chips = SF_W'(dump_chips);
    cfg.lock_dwell = 8'd1;
    if (!$value$plusargs("lock_max=%d", lock_max)) lock_max = 2;
    cfg.lock_max = 8'(lock_max);
    cfg.dll_k1   = (dll != 0) ? 5'd4 : 5'd0;
    cfg.dll_k2   = (dll != 0) ? 5'd10 : 5'd0;
    if (dll != 0) begin
      settle_sample    = 0;
      settle_tau_limit = 0.25;
    end
    if (preamble > 0) begin
      quiet_symbols = (preamble + sf - 1) / sf;
      data_phase    = new[total_samples / sf + 1];
      for (int i = 0; i < data_phase.size(); i++) begin
        bit change = (i < uw) ? 1'b1 : 1'($urandom_range(1));
        data_phase[i] = (i == 0) ? change : data_phase[i-1] ^ change;
      end
    end
    cfg.agc_target = 16'($rtoi((amplitude * amplitude + 2.0 * noise_sigma * noise_sigma) / 256.0));
    $display(
        "phase: amplitude %0.1f, noise %0.1f per rail, phase change every %0d chips, %0d-chip dumps, lock_max %0d",
        amplitude, noise_sigma, flip_chips, dump_chips, lock_max);
    if (preamble > 0)
      $display(
          "phase: no change for %0d symbols, then %0d changes and random data, DLL gains %0d and %0d",
          quiet_symbols,
          uw,
          cfg.dll_k1,
          cfg.dll_k2
      );

    // Start the path fingers half a symbol, and 2 and 4 chips less, into a symbol. Below SF 8
    // they start half a symbol less 1, 2 and 3 chips in (1, 0 and 3 at SF 4), so that at SF 4
    // the changes of two fall in mid sub-dump.
    for (int f = 0; f < FINGERS - 1; f++) begin
      k = future_chip(40);
      if (dll != 0) offset = sf / 2 + ((f + 1) / 2) * ((f % 2 == 1) ? -1 : 1);
      else if (sf < 8) offset = pos_mod(sf / 2 - 1 - f, sf);
      else offset = pos_mod(sf / 2 - 2 * f, sf);
      k = k - pos_mod(k, sf) + 2 * sf + offset;
      assign_finger(f, k, 0.0, nominal_freq(0.0));
      $display("phase: finger %0d starts on chip %0d, %0d chips into a symbol", f, k, pos_mod(k, sf
               ));
    end
    k = future_chip(60);
    truth_off[FINGERS-1] = 1'b1;
    send_assign(FINGERS - 1, longint'($ceil(chip_centre(k))), 0, nominal_freq(0.0), k + 37);
    wait_samples(400);

    // Follow every counter until the samples run out
    foreach (lowest[f]) lowest[f] = int'(cfg.lock_max);
    reached_zero = 1'b0;
    zero_before_lock = 1'b0;
    while (next_index < total_samples - 100) begin
      @(posedge clk);
      if (lock_at > 0 && !symbol_locked && next_index >= lock_at) begin
        @(negedge clk);
        symbol_locked = 1'b1;
        zero_before_lock = reached_zero;
        $display("[%0d] symbol timing known", cycle);
      end
      for (int f = 0; f < FINGERS - 1; f++) begin
        if ((!symbol_locked || after_lock != 0) && int'(status[f].lock_count) < lowest[f])
          lowest[f] = int'(status[f].lock_count);
      end
      if (status[FINGERS-1].lock_count == 0) reached_zero = 1'b1;
    end
    if (lock_at > 0)
      $display("phase: wrong phase reached 0 before symbol lock: %0d", zero_before_lock);

    // Check the path fingers held lock and the wrong phase lost it
    for (int f = 0; f < FINGERS - 1; f++) begin
      $display("phase: finger %0d lowest count %0d, last %0d", f, lowest[f], status[f].lock_count);
      checks++;
      if (lowest[f] == 0) fail($sformatf("finger %0d on the path lost lock", f));
    end
    $display("phase: wrong phase reached 0: %0d", reached_zero);
    checks++;
    if (!reached_zero) fail("finger on the wrong code phase never lost lock");
  endtask

  real scurve_tau [FINGERS][$];
  real scurve_disc[FINGERS][$];

  task automatic test_scurve();
    int step = 4;
    int span = 40;
    total_samples = 80000;
    noise_sigma   = 10.0;
    cfg.dll_k1    = 5'd0;
    cfg.dll_k2    = 5'd0;
    chip_limit    = 1.0;
    $display("scurve: %s discriminator, el_offset %0d, DLL gain zero",
             cfg.dot_disc ? "dot" : "emlp", cfg.el_offset);
    for (int f = 0; f < FINGERS; f++) begin
      assign_finger(f, future_chip(60 + 20 * f), real'(f) / 256.0, nominal_freq(0.0));
    end
    wait_samples(400);
    for (int f = 0; f < FINGERS; f++) nudge(f, -span);
    for (int point = 0; point <= 2 * span / step; point++) begin
      for (int f = 0; f < FINGERS; f++) begin
        meas_tau_sum[f]   = 0.0;
        meas_disc_sum[f]  = 0.0;
        meas_count[f]     = 0;
        meas_from_dump[f] = dumps_seen[f] + 2;
      end
      measure_on = 1'b1;
      for (int f = 0; f < FINGERS; f++) wait_dumps_to(f, meas_from_dump[f] + 10);
      repeat (DISC_LATENCY + 2) @(posedge clk);
      measure_on = 1'b0;
      for (int f = 0; f < FINGERS; f++) begin
        if (meas_count[f] < 4) fail($sformatf("finger %0d too few dumps at a sweep point", f));
        scurve_tau[f].push_back(meas_tau_sum[f] / real'(meas_count[f]));
        scurve_disc[f].push_back(meas_disc_sum[f] / real'(meas_count[f]) / 65536.0);
      end
      $display("scurve point %0d: tau %8.5f disc %8.5f", point, scurve_tau[0][$],
               scurve_disc[0][$]);
      for (int f = 0; f < FINGERS; f++) nudge(f, step);
    end

    // Find the zero crossing and the slope sign
    for (int f = 0; f < FINGERS; f++) begin
      int  crossings = 0;
      real zero = 0.0;
      for (int i = 1; i < scurve_tau[f].size(); i++) begin
        real t0 = scurve_tau[f][i-1];
        real t1 = scurve_tau[f][i];
        real d0 = scurve_disc[f][i-1];
        real d1 = scurve_disc[f][i];
        if ((d0 < 0.0) != (d1 < 0.0) && t0 < 0.25 && t0 > -0.25) begin
          crossings++;
          zero = t0 + (t1 - t0) * (0.0 - d0) / (d1 - d0);
          checks++;
          if ((d1 - d0) / (t1 - t0) <= 0.0)
            fail($sformatf("finger %0d S-curve slope is not positive", f));
        end
      end
      checks++;
      $display("finger %0d: %0d zero crossing(s) near the peak, at %f chip", f, crossings, zero);
      if (crossings != 1) fail($sformatf("finger %0d has %0d zero crossings", f, crossings));
      else if (zero > 1.0 / 64.0 || zero < -1.0 / 64.0)
        fail($sformatf("finger %0d zero crossing %f chip off the true timing", f, zero));
    end
  endtask

  // Main sequence
  initial begin
    int pick;
    if (!$value$plusargs("test=%s", test_name)) test_name = "interp";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_interp_finger: test %s seed %0d", test_name, seed);
    base_config();
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.0;
    if ($value$plusargs("dot=%d", pick)) cfg.dot_disc = 1'(pick);
    if ($value$plusargs("el=%d", pick)) cfg.el_offset = 6'(pick);
    if ($test$plusargs("rect")) rect_pulse = 1'b1;
    finish_signal();
    for (int i = 0; i < CODE_PERIOD; i++) code_bits[i] = 1'($urandom_range(1));
    rec_re    = new[500000];
    rec_im    = new[500000];
    rec_cycle = new[500000];
    for (int f = 0; f < FINGERS; f++) begin
      model[f]           = '{default: 0};
      active[f]          = 1'b0;
      gen_k[f]           = 0;
      gen_set[f]         = 1'b0;
      gen_set_value[f]   = 0;
      sym_shift[f]       = 0;
      start_have[f]      = 1'b0;
      shown_have[f]      = 1'b0;
      shown_symbols[f]   = 0;
      shown_starts[f]    = 0;
      acc[f]             = '{default: 0};
      dumps_seen[f]      = 0;
      lock_count[f]      = 0;
      strobes[f]         = 0;
      skips_mid[f]       = 0;
      repeats_mid[f]     = 0;
      settled_checks[f]  = 0;
      worst_tau[f]       = 0.0;
      first_after_arm[f] = 1'b0;
    end
    max_cycles = 1000000;
    in_valid   = 1'b0;
    in_sample  = '0;
    in_index   = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    source_on = 1'b1;

    case (test_name)
      "interp": test_interp();
      "count": test_count();
      "skip": test_skip();
      "dll": test_dll();
      "arm": test_arm();
      "scurve": test_scurve();
      "reset": test_reset();
      "lock": test_lock();
      "floor": test_floor();
      "phase": test_phase();
      "symstep": test_symstep();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    source_on = 1'b0;
    repeat (60) @(posedge clk);

    // Summarize
    for (int f = 0; f < FINGERS; f++) begin
      $display("finger %0d: %0d strobes, %0d dumps, skips mid-dwell %0d, repeats mid-dwell %0d", f,
               strobes[f], dumps_seen[f], skips_mid[f], repeats_mid[f]);
      if (!random_data && !truth_off[f] && strobes[f] > 0) begin
        longint passed;
        passed = last_point_k[f] - first_point_k[f] + 1;
        checks++;
        $display(
            "finger %0d: transmitted chips passed %0d, worst settled error %f chip (%0d checks)",
            f, passed, worst_tau[f], settled_checks[f]);
        if (active[f] && chip_limit == 0.5 && passed != strobes[f])
          fail($sformatf("finger %0d %0d strobes for %0d chips", f, strobes[f], passed));
      end
      foreach (chip_q[f][i]) begin
        if (chip_q[f][i].strobe_cycle >= 0 && chip_q[f][i].strobe_cycle < cycle)
          fail($sformatf("finger %0d strobe for index %0d never came", f, chip_q[f][i].n));
      end
    end
    if (test_name == "skip") begin
      longint total;
      total = 0;
      for (int f = 0; f < FINGERS; f++) total += (ppm > 0.0) ? skips_mid[f] : repeats_mid[f];
      checks++;
      $display("%0d %s inside a dwell", total, (ppm > 0.0) ? "skips" : "repeats");
      if (total < 16) fail($sformatf("only %0d mid-dwell events", total));
    end
    if (test_name == "dll") begin
      for (int f = 0; f < FINGERS; f++) begin
        checks++;
        if (settled_checks[f] < 1000)
          fail($sformatf("finger %0d only %0d settled checks", f, settled_checks[f]));
      end
    end
    $display("%0d DLL steps merged while waiting for a sample", merges);
    $display("%0d checks, %0d errors, %0d faint misses compared", checks, errors, faint_checks);
    if (checks == 0) $display("TEST FAILED: no checks ran");
    else if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
