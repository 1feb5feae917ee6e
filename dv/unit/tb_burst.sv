// Burst framing testbench

module tb_burst;
  import snf_pkg::*;

  localparam int UW_LATENCY = 6;
  localparam int MISS_LATENCY = 15;
  localparam int COMPLETE_LATENCY = 3;
  localparam int CUT_LATENCY = 14;
  localparam int TAIL_LATENCY = 1;
  localparam int SNR_LATENCY = 15;
  localparam int STAMP_LATENCY = 78;
  localparam int FAST_LATENCY = 10;
  localparam int SOFT_PEAK = 24;
  localparam int NEAR_HYPS = 3;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam longint INDEX_MASK = (64'd1 << INDEX_W) - 1;

  // Clock and reset
  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic                             rst_n;

  // DUT signals
  cfg_t                             cfg;
  ctrl_t                            ctrl;
  logic           [    INDEX_W-1:0] index;
  channel_state_e                   dwell_state;
  dwell_event_t                     dwell_event;
  hyp_decision_t                    hyp;
  data_decision_t                   data;
  finger_status_t [NUM_FINGERS-1:0] finger_status;
  logic           [   FINGER_W-1:0] main_finger;
  logic           [     FREQ_W-1:0] freq;
  timing_cmd_t                      timing_cmd;
  burst_event_t                     burst_event;
  burst_open_t                      burst_open;
  soft_symbol_t                     soft_symbol;
  report_word_t                     report;
  logic           [      SEQ_W-1:0] seq;
  out_status_t                      out_status;

  snf_burst u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_ctrl         (ctrl),
      .i_index        (index),
      .i_state        (dwell_state),
      .i_stamp_hold   (1'b0),
      .i_dwell_event  (dwell_event),
      .i_hyp          (hyp),
      .i_data         (data),
      .i_finger_status(finger_status),
      .i_main_finger  (main_finger),
      .i_freq         (freq),
      .o_timing_cmd   (timing_cmd),
      .o_event        (burst_event),
      .o_open         (burst_open),
      .o_soft         (soft_symbol),
      .o_report       (report),
      .o_seq          (seq),
      .i_out_status   (out_status)
  );

  // Check bookkeeping
  longint      cyc = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  string       test_case;

  task automatic expect_true(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 40) $display("[%0d] ERROR: %s", cyc, what);
    end
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cyc);
      $finish;
    end
  end

  // Sample index, one per cycle; the carrier word moves every cycle
  always @(negedge clk) begin
    if (!rst_n) index <= '0;
    else index <= index + 1'b1;
    freq <= 32'h1357_0000 + FREQ_W'(cyc * 7);
  end

  function automatic logic [FREQ_W-1:0] freq_at(input longint cycle);
    return 32'h1357_0000 + FREQ_W'(cycle * 7);
  endfunction

  // Base-2 logarithm of the SNR formula, table from the real function
  function automatic int log_term(input longint unsigned x);
    int e;
    longint unsigned m;
    if (x == 0) return 0;
    e = 0;
    for (int b = 0; b < 64; b++) if (x[b]) e = b;
    if (e >= 8) m = (x >> (e - 8)) & 255;
    else m = (x << (8 - e)) & 255;
    return 256 * e + int'($floor(256.0 * $ln(1.0 + real'(m) / 256.0) / $ln(2.0) + 0.5));
  endfunction

  // Scenario of one burst
  typedef struct {
    int sf;
    bit dqpsk;
    int boundary;
    int preamble;
    bit send_uw;
    int uw_len;
    int max_err;
    int flips;
    int data_symbols;
    int extra_data;
    int period;
    int hyp_latency;
    int cmd_latency;
    int data_latency;
    int cut_kind;
    int cut_at;
    bit future;
    int late_chips;
    int early_chips;
    int code_period;
    int uw_timeout;
    bit jitter;
    int frame_error;
    int correct_at;
    int step_chip;
    bit flip_second_only;
    bit synthetic;
    int synthetic_end[NUM_HYPS];
    int synthetic_mag[NUM_HYPS];
    int synthetic_flips[NUM_HYPS];
  } scenario_t;

  localparam int CUT_NONE = 0;
  localparam int CUT_ABORT_DATA = 1;
  localparam int CUT_REACQ_DATA = 2;
  localparam int CUT_ABORT_UW = 3;
  localparam int CUT_OVERFLOW = 4;
  localparam int CUT_REACQ_UW = 5;

  function automatic scenario_t default_scenario();
    scenario_t s;
    s.sf = 16;
    s.dqpsk = 0;
    s.boundary = 0;
    s.preamble = 12;
    s.send_uw = 1;
    s.uw_len = 16;
    s.max_err = 0;
    s.flips = 0;
    s.data_symbols = 20;
    s.extra_data = 3;
    s.period = 128;
    s.hyp_latency = 9;
    s.cmd_latency = 6;
    s.data_latency = 4;
    s.cut_kind = CUT_NONE;
    s.cut_at = 0;
    s.future = 0;
    s.late_chips = 0;
    s.early_chips = 0;
    s.code_period = 1023;
    s.uw_timeout = 200;
    s.jitter = 1;
    s.frame_error = 0;
    s.correct_at = 0;
    s.step_chip = 1;
    s.flip_second_only = 0;
    s.synthetic = 0;
    for (int h = 0; h < NUM_HYPS; h++) begin
      s.synthetic_end[h]   = -1;
      s.synthetic_mag[h]   = 0;
      s.synthetic_flips[h] = 0;
    end
    return s;
  endfunction

  // Burst physics
  scenario_t sc;
  bit        running = 0;
  longint    chip_next;
  longint    time_zero;
  int        phase_zero;
  bit        frame_new;
  longint    data_chip;
  longint    frame_origin;
  int        step_symbol;
  int        previous_sym;
  bit        frame_first;
  int        bits_first     [$];
  int        bits_second    [$];
  bit        flip_first     [$];
  bit        flip_second    [$];
  int        symbol_base;
  longint    uw_found_cycle;
  bit        uw_found_seen;
  int        hyp_count;

  typedef struct {
    longint        due;
    hyp_decision_t decision;
  } hyp_entry_t;
  hyp_entry_t hyp_q[$];

  // Per hypothesis window and the bench's own verdicts in decision order
  typedef struct {
    int     hyp;
    int     symbol;
    bit     match;
    int     corr;
    int     errors;
    int     energy;
    longint cycle;
  } verdict_t;
  verdict_t       verdicts        [       $];
  int             window_first    [NUM_HYPS] [$];
  int             window_second   [NUM_HYPS] [$];

  // Data decisions and what must come out
  data_decision_t data_sent       [       $];
  int             data_next;
  bit             overflow_model;
  int             delivered_model;
  bit             cut_done;

  function automatic longint chip_time(input longint k);
    return time_zero + k * longint'(sc.period);
  endfunction

  // Fine timing of a chip in 1/64 chip, as the finger reports it
  function automatic longint fine_of(input longint k);
    return (chip_index_of(k) * 64 - chip_time(k)) / 2;
  endfunction

  // Chip time as the fine field can express it, in 1/64 sample
  function automatic longint seen_time(input longint k);
    return chip_index_of(k) * 64 - 2 * fine_of(k);
  endfunction

  function automatic longint chip_index_of(input longint k);
    longint t = chip_time(k);
    return (t + 63) / 64;
  endfunction

  function automatic int hyp_count_of(input int sf);
    return sf < NUM_HYPS ? sf : NUM_HYPS;
  endfunction

  function automatic int hyp_offset(input int h);
    return h * sc.sf / hyp_count_of(sc.sf);
  endfunction

  function automatic int phys_bit(input int j, input bit second);
    int slot = j + symbol_base;
    if (slot < 0 || slot >= bits_first.size()) return $urandom_range(1);
    return second ? bits_second[slot] : bits_first[slot];
  endfunction

  function automatic bit phys_flip(input int j, input bit second);
    int slot = j + symbol_base;
    if (slot < 0 || slot >= flip_first.size()) return 0;
    return second ? flip_second[slot] : flip_first[slot];
  endfunction

  // Soft decision of hypothesis h, symbol n
  function automatic hyp_decision_t make_hyp(input int h, input int n);
    hyp_decision_t d;
    longint start;
    int offset, distance, dominant, magnitude;
    d = '0;
    d.valid = 1'b1;
    d.hyp = HYP_W'(h);
    d.sym_index = SYM_INDEX_W'(n);
    // A synthetic stream puts the unique word on chosen hypotheses only
    if (sc.synthetic) begin
      int first = sc.synthetic_end[h] - sc.uw_len + 1;
      if (sc.synthetic_end[h] >= 0 && n >= first && n <= sc.synthetic_end[h]) begin
        int u = n - first;
        int bit0 = (sc.dqpsk ? int'(cfg.uw_pattern[2*u]) : int'(cfg.uw_pattern[u])) ^
            int'(u < sc.synthetic_flips[h]);
        int bit1 = sc.dqpsk ? int'(cfg.uw_pattern[2*u+1]) : 0;
        d.soft0 = SOFT_W'(bit0 ? -sc.synthetic_mag[h] : sc.synthetic_mag[h]);
        d.soft1 = SOFT_W'(bit1 ? -sc.synthetic_mag[h] : sc.synthetic_mag[h]);
      end else begin
        d.soft0 = SOFT_W'(3);
        d.soft1 = SOFT_W'(3);
      end
      return d;
    end
    start = longint'(hyp_offset(h)) + longint'(n) * sc.sf - sc.boundary;
    offset = int'(((start % sc.sf) + sc.sf) % sc.sf);
    distance = offset < sc.sf - offset ? offset : sc.sf - offset;
    // Only hypotheses within a sixteenth of a symbol (at least one chip) see the right signs
    if (distance > (sc.sf >= 16 ? sc.sf / 16 : 1)) begin
      d.soft0 = SOFT_W'($urandom_range(20) - 10);
      d.soft1 = SOFT_W'($urandom_range(20) - 10);
      return d;
    end
    dominant = int'((start - offset) / sc.sf);
    if (offset > sc.sf / 2) dominant++;
    magnitude = SOFT_PEAK * (sc.sf - 2 * distance) / sc.sf;
    if (sc.jitter) magnitude = magnitude + $urandom_range(4) - 2;
    if (magnitude < 1) magnitude = 1;
    if (magnitude > 31) magnitude = 31;
    d.soft0 = SOFT_W'((phys_bit(dominant, 0) ^ phys_flip(dominant, 0)) ? -magnitude : magnitude);
    if (sc.dqpsk) begin
      d.soft1 = SOFT_W'((phys_bit(dominant, 1) ^ phys_flip(dominant, 1)) ? -magnitude : magnitude);
    end else begin
      d.soft1 = SOFT_W'($urandom_range(20) - 10);
    end
    return d;
  endfunction

  // The bench's own unique-word comparison
  function automatic verdict_t judge(input hyp_decision_t d, input longint cycle);
    verdict_t v;
    int n = int'(d.sym_index);
    int h = int'(d.hyp);
    int errs = 0;
    int corr = 0;
    int energy = 0;
    window_first[h].push_back(int'($signed(d.soft0)));
    window_second[h].push_back(int'($signed(d.soft1)));
    v.hyp = h;
    v.symbol = n;
    v.cycle = cycle;
    v.match = 0;
    v.corr = 0;
    v.errors = 0;
    v.energy = 0;
    if (window_first[h].size() >= sc.uw_len) begin
      int base = window_first[h].size() - sc.uw_len;
      for (int i = 0; i < sc.uw_len; i++) begin
        int s0 = window_first[h][base+i];
        int s1 = window_second[h][base+i];
        int e0 = sc.dqpsk ? int'(cfg.uw_pattern[2*i]) : int'(cfg.uw_pattern[i]);
        int e1 = sc.dqpsk ? int'(cfg.uw_pattern[2*i+1]) : 0;
        errs += ((s0 < 0) != e0);
        corr += e0 ? -s0 : s0;
        energy += s0 < 0 ? -s0 : s0;
        if (sc.dqpsk) begin
          errs += ((s1 < 0) != e1);
          corr += e1 ? -s1 : s1;
          energy += s1 < 0 ? -s1 : s1;
        end
      end
      v.match  = (errs <= sc.max_err) && (n >= sc.uw_len - 1);
      v.corr   = corr;
      v.errors = errs;
      v.energy = energy;
    end
    return v;
  endfunction

  // Chips of the main finger, hypothesis and data decisions
  always @(negedge clk) begin
    finger_status <= '0;
    hyp <= '0;
    data <= '0;
    if (running) begin
      // The finger stays active and locked between its chips
      finger_status[0].active <= 1'b1;
      finger_status[0].locked <= 1'b1;
      // Emit the main finger's chip for this sample
      if (chip_index_of(chip_next) == (longint'(index) & INDEX_MASK)) begin
        longint k;
        longint q;
        int sym, chip;
        k = chip_next;
        if (frame_new) begin
          q = k - frame_origin;
          sym = int'(q >= 0 ? q / sc.sf : -((-q + sc.sf - 1) / sc.sf));
          chip = int'(q - longint'(sym) * sc.sf);
          // Timing steps of the symbol unit move the frame one chip per symbol
          // towards the truth, each at the second chip of a symbol or, one chip
          // earlier, at the start chip, which then is skipped
          if (frame_origin != data_chip && chip == sc.step_chip && sym >= sc.correct_at &&
              sym != step_symbol) begin
            step_symbol = sym;
            frame_origin += (frame_origin < data_chip) ? 1 : -1;
            q = k - frame_origin;
            sym = int'(q >= 0 ? q / sc.sf : -((-q + sc.sf - 1) / sc.sf));
            chip = int'(q - longint'(sym) * sc.sf);
          end
        end else begin
          sym  = int'(k / sc.sf);
          chip = int'(k % sc.sf);
        end
        finger_status[0].active      <= 1'b1;
        finger_status[0].locked      <= 1'b1;
        finger_status[0].chip_valid  <= 1'b1;
        finger_status[0].chip_index  <= INDEX_W'(chip_index_of(k));
        finger_status[0].fine        <= FINE_W'(fine_of(k));
        finger_status[0].code_phase  <= CODE_PHASE_W'((longint'(phase_zero) + k) % sc.code_period);
        // The finger flags chip 0 and the first chip of the next symbol index
        finger_status[0].sym_start   <= (chip == 0) || (sym == previous_sym + 1);
        finger_status[0].chip_in_sym <= SF_W'(chip);
        finger_status[0].sym_index   <= SYM_INDEX_W'(sym);
        if (!frame_new && chip == 0) symbol_start_cycle.push_back(cyc);
        // Chips the stamp must take: the first of the new frame, then data symbol starts
        if (frame_new && sym >= 0 && (frame_first ||
                                      ((chip == 0 || sym == previous_sym + 1) && sym < sc.data_symbols))) begin
          frame_chip_cycle = cyc;
          final_chip = (chip == 0 && sym == sc.data_symbols - 1);
        end
        // First chip on the finger at or past the last chip of the last data symbol
        if (frame_new && last_chip_cycle < 0 &&
            (sym >= sc.data_symbols || (sym == sc.data_symbols - 1 && chip == sc.sf - 1)))
          last_chip_cycle = cyc;
        frame_first  = 0;
        previous_sym = sym;
        // Hypotheses that complete a symbol with this chip
        if (!uw_found_seen || cyc < uw_found_cycle + 40) begin
          for (int h = 0; h < hyp_count; h++) begin
            longint after;
            after = k + 1 - hyp_offset(h);
            if (after >= sc.sf && after % sc.sf == 0) begin
              hyp_entry_t e;
              e.due = cyc + sc.hyp_latency;
              e.decision = make_hyp(h, int'(after / sc.sf) - 1);
              hyp_q.push_back(e);
            end
          end
        end
        chip_next++;
      end

      // Present one due hypothesis decision
      if (hyp_q.size() > 0 && hyp_q[0].due <= cyc) begin
        hyp_entry_t e;
        e = hyp_q.pop_front();
        hyp <= e.decision;
        if (!uw_found_seen) verdicts.push_back(judge(e.decision, cyc));
      end

      // Present data decisions once their last chip has passed, or early_chips before, as the
      // product buffer gives them for a winner before the boundary
      if (uw_found_seen && cyc >= uw_found_cycle + sc.data_latency &&
          data_next < sc.data_symbols + sc.extra_data &&
          chip_next > data_chip + longint'(data_next + 1) * sc.sf - 1 - longint'(sc.early_chips)) begin
        data_decision_t d;
        d = '0;
        d.valid = 1'b1;
        d.sym_index = SYM_INDEX_W'(data_next);
        d.erasure = ($urandom_range(9) == 0);
        d.soft0 = SOFT_W'($urandom_range(62) - 31);
        d.soft1 = SOFT_W'($urandom_range(62) - 31);
        d.mag = CORDIC_W'($urandom_range(60000, 100));
        d.phase_error = ANGLE_W'($urandom_range(4095));
        d.fingers = NUM_FINGERS'($urandom_range(15));
        data <= d;
        data_sent.push_back(d);
        data_cycle.push_back(cyc);
        data_next++;
      end

      // Apply the symbol phase some cycles after uw_found
      if (uw_found_seen && cyc == uw_found_cycle + sc.cmd_latency) begin
        frame_new   = 1;
        frame_first = 1;
        if (sc.future) data_chip = chip_next + 5;
        if (sc.late_chips > 0) data_chip = chip_next - sc.late_chips;
        frame_origin = data_chip + sc.frame_error;
        step_symbol  = -1;
      end
    end
  end

  // Output unit model
  always @(negedge clk) begin
    if (!rst_n) begin
      out_status <= '0;
    end else begin
      out_status.overflow  <= overflow_model;
      out_status.delivered <= DATA_SYMBOLS_W'(delivered_model);
    end
  end

  // Monitors of the DUT
  soft_symbol_t    soft_log          [$];
  longint          soft_cycle        [$];
  report_word_t    report_log        [$];
  longint          report_cycle      [$];
  burst_event_t    event_log         [$];
  longint          event_cycle       [$];
  timing_cmd_t     timing_log        [$];
  longint          timing_cycle      [$];
  burst_open_t     open_log          [$];
  int              erasures_model;
  int              fingers_model;
  longint unsigned signal_model;
  longint unsigned noise_model;
  bit              in_burst_q;
  bit              overflow_q;
  bit              soft_overflow     [$];
  longint          symbol_start_cycle[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (soft_symbol.valid) begin
        soft_log.push_back(soft_symbol);
        soft_cycle.push_back(cyc);
        if (!out_status.overflow) delivered_model++;
      end
      if (report.valid) begin
        report_log.push_back(report);
        report_cycle.push_back(cyc);
      end
      if (burst_event.start || burst_event.uw_found || burst_event.uw_miss || burst_event.complete ||
          burst_event.truncated || burst_event.aborted) begin
        event_log.push_back(burst_event);
        event_cycle.push_back(cyc);
      end
      if (timing_cmd.burst_start || timing_cmd.uw_found || timing_cmd.burst_end) begin
        timing_log.push_back(timing_cmd);
        timing_cycle.push_back(cyc);
      end
      if (burst_open.valid) begin
        open_log.push_back(burst_open);
        delivered_model = 0;
      end
      if (timing_cmd.uw_found && running) begin
        uw_found_seen  = 1;
        uw_found_cycle = cyc;
      end
      // Record the overflow flag the DUT saw when it took each symbol
      if (soft_symbol.valid) soft_overflow.push_back(overflow_q);
      overflow_q <= out_status.overflow;
      if (burst_event.in_burst != in_burst_q) begin
        expect_true(
            burst_event.in_burst ? burst_event.start : (burst_event.uw_miss || burst_event.complete ||
                    burst_event.truncated || burst_event.aborted),
            "in_burst changed without a start or end event");
      end
      in_burst_q <= burst_event.in_burst;
    end else begin
      in_burst_q <= 1'b0;
    end
  end

  // Cycle the DUT's stamp became ready and the latest period record before it,
  // read through the hierarchy for the latency check only
  longint stamp_done_cycle;
  longint record_cycle;
  longint record_before_done;
  longint cut_cycle;
  longint handoff_cycle;
  longint frame_chip_cycle;
  longint last_chip_cycle;
  bit     final_chip;
  longint data_cycle         [$];
  logic   stamp_done_q;
  always @(posedge clk) begin
    if (running && u_dut.u_stamp.span_ready_r) record_cycle = cyc;
    if (running && u_dut.stamp_done && !stamp_done_q) begin
      stamp_done_cycle   = cyc;
      record_before_done = record_cycle;
    end
    stamp_done_q <= u_dut.stamp_done;
  end

  // Start one burst with the scenario
  task automatic start_burst(input scenario_t s);
    sc = s;
    cfg.sf = SF_W'(s.sf);
    cfg.dqpsk = s.dqpsk;
    cfg.uw_len = 7'(s.uw_len);
    cfg.uw_max_err = 7'(s.max_err);
    cfg.uw_timeout = 16'(s.uw_timeout);
    cfg.data_symbols = DATA_SYMBOLS_W'(s.data_symbols);
    cfg.code_period = CODE_PHASE_W'(s.code_period);
    for (int i = 0; i < UW_BITS; i++) cfg.uw_pattern[i] = 1'($urandom_range(1));

    // Physical symbols: random preamble, the unique word, random data
    bits_first.delete();
    bits_second.delete();
    flip_first.delete();
    flip_second.delete();
    symbol_base = 4;
    for (int j = -symbol_base; j < s.preamble + s.uw_len + s.data_symbols + 40; j++) begin
      int u = j - s.preamble;
      if (s.send_uw && u >= 0 && u < s.uw_len) begin
        bits_first.push_back(s.dqpsk ? int'(cfg.uw_pattern[2*u]) : int'(cfg.uw_pattern[u]));
        bits_second.push_back(s.dqpsk ? int'(cfg.uw_pattern[2*u+1]) : 0);
      end else begin
        bits_first.push_back($urandom_range(1));
        bits_second.push_back($urandom_range(1));
      end
      flip_first.push_back(0);
      flip_second.push_back(0);
    end
    for (int f = 0; f < s.flips; f++) begin
      int slot = symbol_base + s.preamble + ((f * 7 + 3) % s.uw_len);
      if (s.dqpsk && (f % 2 == 1 || s.flip_second_only)) flip_second[slot] = 1;
      else flip_first[slot] = 1;
    end

    hyp_q.delete();
    verdicts.delete();
    for (int h = 0; h < NUM_HYPS; h++) begin
      window_first[h].delete();
      window_second[h].delete();
    end
    data_sent.delete();
    soft_log.delete();
    soft_cycle.delete();
    soft_overflow.delete();
    symbol_start_cycle.delete();
    report_log.delete();
    report_cycle.delete();
    event_log.delete();
    event_cycle.delete();
    timing_log.delete();
    timing_cycle.delete();
    data_next = 0;
    overflow_model = 0;
    cut_done = 0;
    erasures_model = 0;
    fingers_model = 0;
    signal_model = 0;
    noise_model = 0;
    uw_found_seen = 0;
    uw_found_cycle = -1;
    stamp_done_cycle = -1;
    record_cycle = -1;
    record_before_done = -1;
    cut_cycle = -1;
    frame_chip_cycle = -1;
    last_chip_cycle = -1;
    final_chip = 0;
    data_cycle.delete();
    frame_new = 0;
    frame_first = 0;
    hyp_count = hyp_count_of(s.sf);
    chip_next = 0;
    phase_zero = $urandom_range(s.code_period - 1);
    data_chip = longint'(s.boundary) + longint'(s.preamble + s.uw_len) * s.sf;

    previous_sym = -2;

    @(negedge clk);
    dwell_event.handoff <= 1'b1;
    handoff_cycle = cyc;
    dwell_state <= CH_TRACK;
    time_zero = (longint'(index) + 30) * 64 - $urandom_range(63);
    running   = 1;
    @(negedge clk);
    dwell_event.handoff <= 1'b0;
  endtask

  // Wait for the report of the running burst
  task automatic wait_report(input longint limit);
    longint start = cyc;
    while (report_log.size() < REPORT_WORDS && cyc - start < limit) begin
      @(posedge clk);
      // Cut the burst as the scenario asks
      if (!cut_done) begin
        if ((sc.cut_kind == CUT_ABORT_DATA || sc.cut_kind == CUT_REACQ_DATA || sc.cut_kind == CUT_OVERFLOW) &&
            soft_log.size() >= sc.cut_at) begin
          @(negedge clk);
          if (sc.cut_kind == CUT_ABORT_DATA) ctrl.enable <= 1'b0;
          if (sc.cut_kind == CUT_REACQ_DATA) dwell_event.reacq_timeout <= 1'b1;
          if (sc.cut_kind != CUT_OVERFLOW) cut_cycle = cyc;
          if (sc.cut_kind == CUT_OVERFLOW) overflow_model = 1;
          cut_done = (sc.cut_kind != CUT_OVERFLOW);
          if (sc.cut_kind == CUT_OVERFLOW) sc.cut_kind = CUT_NONE;
          @(negedge clk);
          dwell_event.reacq_timeout <= 1'b0;
        end
        if ((sc.cut_kind == CUT_ABORT_UW || sc.cut_kind == CUT_REACQ_UW) && hyp_q.size() > 0 &&
            verdicts.size() >= sc.cut_at) begin
          @(negedge clk);
          if (sc.cut_kind == CUT_ABORT_UW) ctrl.enable <= 1'b0;
          else dwell_event.reacq_timeout <= 1'b1;
          cut_cycle = cyc;
          cut_done  = 1;
          @(negedge clk);
          dwell_event.reacq_timeout <= 1'b0;
        end
      end
    end
    expect_true(report_log.size() == REPORT_WORDS, $sformatf(
                "%0d report words within %0d cycles", report_log.size(), limit));
    wait_cycles(5);
    running = 0;
    ctrl.enable <= 1'b1;
    dwell_state <= CH_SEARCH;
  endtask

  // Expected choice of the unique-word rule from the bench's verdicts
  task automatic expected_choice(output int found, output int hyp_out, output int symbol_out,
                                 output longint cycle_out, output int first_hyp,
                                 output int last_verdict);
    int first = -1;
    int hyps = sc.sf < NUM_HYPS ? sc.sf : NUM_HYPS;
    int best;
    int fewest;
    int start = 0;
    found = 0;
    last_verdict = -1;

    // Take the first match whose window has its best match within NEAR_HYPS hypotheses of the
    // energy peak, circular over the hypotheses in use, or a peak that matches itself. The first
    // of equal energies and of equal correlations counts. A window cut short by the end of the
    // verdicts stands as it is.
    forever begin
      int peak;
      int window_best;
      int gap;
      bit near;
      first = -1;
      for (int i = start; i < verdicts.size(); i++) begin
        if (verdicts[i].match) begin
          first = i;
          break;
        end
      end
      if (first < 0) return;
      peak = first;
      window_best = first;
      for (int i = first + 1; i < first + hyps && i < verdicts.size(); i++) begin
        if (verdicts[i].energy > verdicts[peak].energy) peak = i;
        if (verdicts[i].match && verdicts[i].corr > verdicts[window_best].corr) window_best = i;
      end
      gap = verdicts[window_best].hyp - verdicts[peak].hyp;
      if (gap < 0) gap = -gap;
      near = gap <= NEAR_HYPS || hyps - gap <= NEAR_HYPS;
      if (near || verdicts[peak].match || first + hyps > verdicts.size()) break;
      $display(
          "[%0d] window from hypothesis %0d symbol %0d dropped, best match on %0d, energy peak on %0d misses",
          cyc, verdicts[first].hyp, verdicts[first].symbol, verdicts[window_best].hyp,
          verdicts[peak].hyp);
      start = first + hyps;
    end
    found = 1;
    first_hyp = verdicts[first].hyp;

    // Largest correlation over one symbol of every hypothesis
    best = first;
    fewest = verdicts[first].errors;
    for (int i = first + 1; i < first + hyps && i < verdicts.size(); i++) begin
      if (!verdicts[i].match) continue;
      if (verdicts[i].corr > verdicts[best].corr) best = i;
      if (verdicts[i].errors < fewest) fewest = verdicts[i].errors;
    end
    last_verdict = first + hyps - 1;

    // Fewer errors in the next symbol, unless the burst has one data symbol
    if (fewest > 0 && sc.data_symbols > 1) begin
      int later = -1;
      for (int i = first + hyps; i < first + 2 * hyps && i < verdicts.size(); i++) begin
        if (!verdicts[i].match || verdicts[i].errors >= fewest) continue;
        if (later < 0 || verdicts[i].errors < verdicts[later].errors ||
            (verdicts[i].errors == verdicts[later].errors && verdicts[i].corr > verdicts[later].corr))
          later = i;
      end
      if (later >= 0) best = later;
      last_verdict = first + 2 * hyps - 1;
    end
    hyp_out = verdicts[best].hyp;
    symbol_out = verdicts[best].symbol;
    cycle_out = verdicts[best].cycle;
  endtask

  // Check the end event, the report and the data of the burst
  task automatic check_burst(input int burst_number, input int want_hyp, input string want_end);
    int found, choice_hyp, choice_symbol, first_hyp, last_verdict;
    longint choice_cycle;
    longint w[REPORT_WORDS];
    int ends = 0;
    string end_name = "";
    int status, trunc;
    int uw_found_events = 0;
    int passed;

    expected_choice(found, choice_hyp, choice_symbol, choice_cycle, first_hyp, last_verdict);

    // Random symbols can match the unique word by chance, and the rule takes
    // such a match like any other. The true unique word must still miss.
    if (want_end == "uw_miss" && found) begin
      int true_end = sc.preamble + sc.uw_len - 1;
      foreach (verdicts[v]) begin
        if (verdicts[v].match && verdicts[v].symbol == true_end && hyp_offset(
                verdicts[v].hyp
            ) == sc.boundary % sc.sf)
          expect_true(!sc.send_uw, "the unique word with too many errors matched");
      end
      $display("[%0d] random symbols match the unique word at hypothesis %0d symbol %0d", cyc,
               choice_hyp, choice_symbol);
      want_end = "complete";
      want_hyp = -1;
    end

    // Latencies of the burst start, the choice, the data path and the time stamp
    foreach (event_log[i]) begin
      if (event_log[i].start)
        expect_true(event_cycle[i] == handoff_cycle + 1,
                    "start event not one cycle after the hand-off");
    end
    foreach (timing_log[i]) begin
      if (timing_log[i].burst_start)
        expect_true(timing_cycle[i] == handoff_cycle + 1,
                    "burst_start not one cycle after the hand-off");
      if (timing_log[i].uw_found && found && last_verdict < verdicts.size()) begin
        expect_true(timing_cycle[i] == verdicts[last_verdict].cycle + UW_LATENCY + 1, $sformatf(
                    "uw_found %0d cycles after the last verdict of the window",
                    timing_cycle[i] - verdicts[last_verdict].cycle - UW_LATENCY
                    ));
      end
    end
    for (int i = 0; i < soft_cycle.size() && i < data_cycle.size(); i++) begin
      expect_true(soft_cycle[i] == data_cycle[i] + 1, $sformatf(
                  "soft symbol %0d not one cycle after its decision", i));
    end
    // The last data symbol start is prepared ahead once the unit has had the
    // time; any other last chip is computed in full, perhaps after a running
    // job, and again after each later period record
    if (stamp_done_cycle >= 0 && want_end == "complete") begin
      longint ready_from = frame_chip_cycle;
      longint ready_limit = 2 * STAMP_LATENCY;
      // A record also makes the unit prepare the last data symbol start first
      if (!final_chip && record_before_done > ready_from) begin
        ready_from  = record_before_done;
        ready_limit = 3 * STAMP_LATENCY;
      end
      if (final_chip && frame_chip_cycle > uw_found_cycle + 2 * STAMP_LATENCY)
        expect_true(stamp_done_cycle == frame_chip_cycle + FAST_LATENCY, $sformatf(
                    "time stamp ready %0d cycles after the last data symbol start",
                    stamp_done_cycle - frame_chip_cycle
                    ));
      else
        expect_true(
            stamp_done_cycle >= ready_from + FAST_LATENCY &&
            stamp_done_cycle <= ready_from + ready_limit,
            $sformatf(
            "time stamp ready %0d cycles after the last chip taken or period record",
            stamp_done_cycle - ready_from
            ));
    end

    // Sums over the symbols the DUT passed
    for (int i = 0; i < soft_log.size() && i < data_sent.size(); i++) begin
      int error_value = int'($signed(data_sent[i].phase_error));
      if (error_value < 0) error_value = -error_value;
      if (data_sent[i].erasure && !soft_overflow[i]) erasures_model++;
      fingers_model |= int'(data_sent[i].fingers);
      signal_model += longint'(data_sent[i].mag);
      noise_model += longint'(data_sent[i].mag) * longint'(error_value);
    end

    // Events
    foreach (event_log[i]) begin
      if (event_log[i].uw_found) uw_found_events++;
      if (event_log[i].uw_miss) begin
        ends++;
        end_name = "uw_miss";
      end
      if (event_log[i].complete) begin
        ends++;
        end_name = "complete";
      end
      if (event_log[i].truncated) begin
        ends++;
        end_name = "truncated";
      end
      if (event_log[i].aborted) begin
        ends++;
        end_name = "aborted";
      end
    end
    expect_true(event_log.size() > 0 && event_log[0].start, "no start event");
    expect_true(ends == 1, $sformatf("%0d end events", ends));
    expect_true(end_name == want_end, $sformatf("end event %s, expected %s", end_name, want_end));
    expect_true(
        open_log.size() == burst_number + 1 && open_log[burst_number].seq == SEQ_W'(burst_number),
        "burst opening or its sequence number");
    expect_true(seq == SEQ_W'(burst_number), $sformatf("o_seq %0d, expected %0d", seq, burst_number
                ));
    expect_true(timing_log.size() > 0 && timing_log[0].burst_start,
                "no burst_start timing command");
    expect_true(timing_log.size() > 0 && timing_log[timing_log.size()-1].burst_end,
                "no burst_end timing command");

    // Unique-word choice
    if (want_end != "uw_miss" && sc.cut_kind != CUT_ABORT_UW && sc.cut_kind != CUT_REACQ_UW) begin
      timing_cmd_t t;
      bit seen = 0;
      foreach (timing_log[i])
      if (timing_log[i].uw_found) begin
        t = timing_log[i];
        seen = 1;
      end
      expect_true(
          found && seen, seen ? $sformatf(
          "uw_found hyp %0d data_start %0d where the rule takes no match", t.hyp, t.data_start
          ) : "unique word not found");
      expect_true(uw_found_events == 1, "uw_found event count");
      if (found && seen) begin
        expect_true(int'(t.hyp) == choice_hyp && int'(t.data_start) == choice_symbol + 1, $sformatf(
                    "uw_found hyp %0d data_start %0d, rule gives %0d and %0d",
                    t.hyp,
                    t.data_start,
                    choice_hyp,
                    choice_symbol + 1
                    ));
        if (want_hyp >= 0) begin
          expect_true(int'(t.hyp) == want_hyp && int'(t.data_start) == sc.preamble + sc.uw_len,
                      $sformatf(
                      "uw_found hyp %0d data_start %0d, true boundary is hyp %0d data_start %0d",
                      t.hyp,
                      t.data_start,
                      want_hyp,
                      sc.preamble + sc.uw_len
                      ));
        end
      end
    end else begin
      expect_true(uw_found_events == 0, "uw_found in a burst without the unique word");
    end
    if (want_end == "uw_miss") begin
      longint limit_cycle = symbol_start_cycle.size() >= sc.uw_timeout ? symbol_start_cycle[sc.uw_timeout-1] : -1;
      longint end_at = event_cycle[event_cycle.size()-1];
      expect_true(
          limit_cycle >= 0 && end_at == limit_cycle + MISS_LATENCY, $sformatf(
          "unique-word miss at %0d, symbol %0d started at %0d", end_at, sc.uw_timeout, limit_cycle
          ));
    end

    // Soft symbols: exactly the passed ones, in order, last on the final one
    passed = soft_log.size();
    if (want_end == "complete") begin
      expect_true(passed == sc.data_symbols, $sformatf(
                  "%0d soft_symbol symbols, expected %0d", passed, sc.data_symbols));
    end else begin
      expect_true(passed <= sc.data_symbols, "more soft_symbol symbols than data symbols");
    end
    for (int i = 0; i < passed && i < data_sent.size(); i++) begin
      soft_symbol_t want;
      want = '0;
      want.valid = 1'b1;
      want.pair = sc.dqpsk;
      want.soft0 = data_sent[i].soft0;
      want.soft1 = sc.dqpsk ? data_sent[i].soft1 : '0;
      want.last = (i == sc.data_symbols - 1);
      expect_true(soft_log[i] == want, $sformatf(
                  "soft_symbol symbol %0d: %p, expected %p", i, soft_log[i], want));
    end

    // The burst never ends before the last chip of its data has reached the finger
    if (want_end == "complete") begin
      expect_true(last_chip_cycle >= 0 && event_cycle[event_cycle.size()-1] > last_chip_cycle,
                  $sformatf(
                  "end event at cycle %0d, last data chip at %0d",
                  event_cycle[event_cycle.size()-1],
                  last_chip_cycle
                  ));
    end

    // The end event follows the last data decision or the last data chip, whichever is later,
    // and never waits for the time stamp
    if (want_end == "complete" && soft_cycle.size() > 0 && last_chip_cycle >= 0) begin
      longint end_due = soft_cycle[soft_cycle.size()-1] - 1 + COMPLETE_LATENCY;
      if (end_due < last_chip_cycle + TAIL_LATENCY) end_due = last_chip_cycle + TAIL_LATENCY;
      expect_true(event_cycle[event_cycle.size()-1] == end_due, $sformatf(
                  "end event %0d cycles after the last data decision and %0d after the last data chip, %0d and %0d expected",
                  event_cycle[event_cycle.size()-1] - soft_cycle[soft_cycle.size()-1] + 1,
                  event_cycle[event_cycle.size()-1] - last_chip_cycle,
                  end_due - soft_cycle[soft_cycle.size()-1] + 1,
                  end_due - last_chip_cycle
                  ));
    end

    if (cut_cycle >= 0) begin
      expect_true(
          event_cycle[event_cycle.size()-1] == cut_cycle + CUT_LATENCY, $sformatf(
          "end event %0d cycles after the cut", event_cycle[event_cycle.size()-1] - cut_cycle));
    end

    // Report words, contiguous and last on the final word
    if (report_log.size() != REPORT_WORDS) return;
    for (int i = 0; i < REPORT_WORDS; i++) begin
      w[i] = longint'(report_log[i].data);
      expect_true(report_log[i].last == (i == REPORT_WORDS - 1), $sformatf(
                  "last flag on report word %0d", i));
      if (i > 0)
        expect_true(report_cycle[i] == report_cycle[i-1] + 1, "report words not contiguous");
    end
    // A burst with all its data reports once the SNR and the time stamp are ready, any other
    // burst right away
    if (passed == sc.data_symbols && cut_cycle < 0 && soft_cycle.size() > 0) begin
      longint ready = soft_cycle[soft_cycle.size()-1] - 1 + SNR_LATENCY;
      if (ready < event_cycle[event_cycle.size()-1] + 2)
        ready = event_cycle[event_cycle.size()-1] + 2;
      if (ready < stamp_done_cycle + 2) ready = stamp_done_cycle + 2;
      expect_true(report_cycle[0] == ready, $sformatf(
                  "first report word %0d cycles after the last data decision, %0d expected",
                  report_cycle[0] - soft_cycle[soft_cycle.size()-1] + 1,
                  ready - soft_cycle[soft_cycle.size()-1] + 1
                  ));
    end else begin
      expect_true(report_cycle[0] == event_cycle[event_cycle.size()-1] + 1,
                  "report not right after the end event");
    end
    if (soft_cycle.size() > 0)
      expect_true(report_cycle[0] > soft_cycle[soft_cycle.size()-1], "report before data");

    status = int'(w[0][39:32]);
    trunc  = int'(w[0][47:40]);
    expect_true(w[0][31:0] == burst_number, $sformatf("W0 sequence %0d", w[0][31:0]));
    expect_true(w[0][63:52] == 0 && w[3][63:62] == 0 && w[4][63:16] == 0, "reserved report bits");
    case (want_end)
      "complete":
      expect_true(status == STATUS_COMPLETE && trunc == TRUNC_NONE, "status of a complete burst");
      "uw_miss":
      expect_true(status == STATUS_UW_MISS && trunc == TRUNC_NONE, "status of a unique-word miss");
      "aborted":
      expect_true(status == STATUS_TRUNCATED && trunc == TRUNC_ABORT, "status of an aborted burst");
      "truncated": begin
        if (sc.cut_kind == CUT_REACQ_DATA || sc.cut_kind == CUT_REACQ_UW)
          expect_true(status == STATUS_TRUNCATED && trunc == TRUNC_REACQ, $sformatf(
                      "status %0d/%0d of a reacquisition cut", status, trunc));
        else
          expect_true(status == STATUS_TRUNCATED && trunc == TRUNC_OVERFLOW, $sformatf(
                      "status %0d/%0d of an overflow", status, trunc));
      end
      default: ;
    endcase
    expect_true(int'(w[0][51:48]) == (fingers_model & 15), $sformatf(
                "finger mask %h, expected %h", w[0][51:48], fingers_model));
    expect_true(w[1][31:0] == delivered_model, $sformatf(
                "delivered %0d, expected %0d", w[1][31:0], delivered_model));
    expect_true(w[1][63:32] == erasures_model, $sformatf(
                "erasures %0d, expected %0d", w[1][63:32], erasures_model));
    begin
      int want_snr = log_term(signal_model) - log_term(noise_model);
      expect_true(int'($signed(w[4][15:0])) == want_snr, $sformatf(
                  "SNR %0d, expected %0d (S %0d, N %0d)",
                  $signed(
                      w[4][15:0]
                  ),
                  want_snr,
                  signal_model,
                  noise_model
                  ));
    end
    if (found && want_end != "uw_miss" && sc.cut_kind != CUT_ABORT_UW && sc.cut_kind != CUT_REACQ_UW) begin
      longint t0 = seen_time(data_chip);
      longint want_stamp = (((t0 + 32) >> 6) - RRC_DELAY) & INDEX_MASK;
      longint want_phase = (longint'(phase_zero) + data_chip) % sc.code_period;
      int want_fine = int'(fine_of(data_chip));
      // At exactly 2 samples per chip the measured period is exact, so is the
      // stamp. Otherwise the projection may move it by 1/64 chip or so, which
      // can round the stamp to the next sample.
      longint stamp_slack = (sc.period == 128) ? 0 : 1;
      int fine_slack = (sc.period == 128) ? 1 : 2;
      longint stamp_miss = longint'(w[2]) - want_stamp;
      int fine_miss = int'(w[3][61:56]) - want_fine;
      expect_true(w[3][31:0] == longint'(freq_at(choice_cycle + UW_LATENCY)), $sformatf(
                  "frequency %h, expected %h", w[3][31:0], freq_at(choice_cycle + UW_LATENCY)));
      expect_true(stamp_miss <= stamp_slack && -stamp_miss <= stamp_slack, $sformatf(
                  "time stamp %0d, expected %0d", w[2], want_stamp));
      expect_true(w[3][55:32] == want_phase, $sformatf(
                  "code phase %0d, expected %0d", w[3][55:32], want_phase));
      // The finger's fine timing has 1/64-chip steps, so one step either way is
      // allowed, and 32 steps are a whole sample that the stamp carries
      if (fine_miss > 16) fine_miss -= 32;
      if (fine_miss < -16) fine_miss += 32;
      expect_true(fine_miss <= fine_slack && -fine_miss <= fine_slack, $sformatf(
                  "fine %0d, expected %0d", w[3][61:56], want_fine));
    end else begin
      expect_true(w[2] == 0 && w[3] == 0,
                  "time stamp or frequency in a burst without the unique word");
    end
  endtask

  // Cases
  int bursts = 0;

  task automatic run_burst(input scenario_t s, input int want_hyp, input string want_end);
    $display("[%0d] burst %0d: SF %0d %s boundary %0d, expect %s", cyc, bursts, s.sf,
             s.dqpsk ? "DQPSK" : "DBPSK", s.boundary, want_end);
    start_burst(s);
    wait_report(200000 + 4 * longint'(s.sf) * (s.preamble + s.uw_len + s.data_symbols + 10));
    check_burst(bursts, want_hyp, want_end);
    bursts++;
    wait_cycles(20);
  endtask

  task automatic case_hypotheses();
    scenario_t s;
    for (int h = 0; h < NUM_HYPS; h++) begin
      s = default_scenario();
      s.boundary = h;
      s.dqpsk = (h % 2 == 1);
      run_burst(s, h, "complete");
    end
    s = default_scenario();
    s.sf = 64;
    for (int h = 0; h < NUM_HYPS; h += 5) begin
      s.boundary = 4 * h;
      run_burst(s, h, "complete");
    end
  endtask

  task automatic case_wrap();
    scenario_t s;
    int found, choice_hyp, choice_symbol, first_hyp, last_verdict;
    longint choice_cycle;
    // SF 16: hypothesis 15 matches one chip before the true boundary at hypothesis 0
    s = default_scenario();
    s.sf = 16;
    s.boundary = 0;
    run_burst(s, 0, "complete");
    expected_choice(found, choice_hyp, choice_symbol, choice_cycle, first_hyp, last_verdict);
    expect_true(found && first_hyp == 15, $sformatf(
                "first match at hypothesis %0d, not 15", first_hyp));
    // SF 4: hypotheses 3 and 0
    s = default_scenario();
    s.sf = 4;
    s.boundary = 0;
    s.dqpsk = 1;
    run_burst(s, 0, "complete");
    expected_choice(found, choice_hyp, choice_symbol, choice_cycle, first_hyp, last_verdict);
    expect_true(found && first_hyp == 3, $sformatf("first match at hypothesis %0d, not 3", first_hyp
                ));
    // SF 4, boundary at hypothesis 2: hypotheses 1 and 2, no wrap
    s.boundary = 2;
    run_burst(s, 2, "complete");
  endtask

  task automatic case_errors();
    scenario_t s;
    s = default_scenario();
    s.uw_len = 32;
    s.max_err = 3;
    s.flips = 3;
    s.boundary = 5;
    run_burst(s, 5, "complete");
    s.dqpsk = 1;
    s.uw_len = 64;
    s.max_err = 4;
    s.flips = 4;
    s.boundary = 9;
    run_burst(s, 9, "complete");
    // One error more than allowed: no match at all
    s = default_scenario();
    s.max_err = 1;
    s.flips = 2;
    s.uw_timeout = 60;
    run_burst(s, -1, "uw_miss");
  endtask

  task automatic case_rule();
    scenario_t s;
    int found, choice_hyp, choice_symbol, first_hyp, last_verdict;
    longint choice_cycle;
    // Equal correlations: the earlier of two hypotheses one chip either side of the boundary
    s = default_scenario();
    s.sf = 32;
    s.boundary = 1;
    s.jitter = 0;
    run_burst(s, 0, "complete");
    expected_choice(found, choice_hyp, choice_symbol, choice_cycle, first_hyp, last_verdict);
    expect_true(found && first_hyp == 0 && choice_hyp == 0, $sformatf(
                "tie: first %0d, chosen %0d", first_hyp, choice_hyp));
    // The fifteenth completion after the first match is still compared, the sixteenth is not
    s = default_scenario();
    s.synthetic = 1;
    s.uw_len = 12;
    s.synthetic_end[5] = 20;
    s.synthetic_mag[5] = 8;
    s.synthetic_end[4] = 21;
    s.synthetic_mag[4] = 20;
    s.synthetic_end[6] = 21;
    s.synthetic_mag[6] = 21;
    s.boundary = 4;
    s.preamble = 22 - s.uw_len;
    run_burst(s, 4, "complete");
    // A match with one error on hypothesis 13 a symbol early, the true one in the next symbol
    s = default_scenario();
    s.synthetic = 1;
    s.uw_len = 12;
    s.max_err = 1;
    s.synthetic_end[13] = 19;
    s.synthetic_mag[13] = 30;
    s.synthetic_flips[13] = 1;
    s.synthetic_end[4] = 21;
    s.synthetic_mag[4] = 12;
    s.synthetic_end[5] = 21;
    s.synthetic_mag[5] = 20;
    s.boundary = 5;
    s.preamble = 22 - s.uw_len;
    run_burst(s, 5, "complete");
    expected_choice(found, choice_hyp, choice_symbol, choice_cycle, first_hyp, last_verdict);
    expect_true(found && first_hyp == 13 && choice_hyp == 5, $sformatf(
                "early match: first %0d, chosen %0d", first_hyp, choice_hyp));
    // The same errors in the next symbol keep the early match
    s.synthetic_flips[4] = 1;
    s.synthetic_flips[5] = 1;
    run_burst(s, -1, "complete");
    expected_choice(found, choice_hyp, choice_symbol, choice_cycle, first_hyp, last_verdict);
    expect_true(found && choice_hyp == 13, $sformatf("equal errors: chosen %0d, not 13", choice_hyp
                ));
    // A weak match with one error on hypothesis 13 two symbols early, while hypothesis 5 decides
    // the shifted word with more energy
    s.synthetic_flips[4] = 0;
    s.synthetic_flips[5] = 0;
    s.synthetic_end[13]  = 18;
    s.synthetic_mag[13]  = 10;
    run_burst(s, 5, "complete");
    expected_choice(found, choice_hyp, choice_symbol, choice_cycle, first_hyp, last_verdict);
    expect_true(found && choice_hyp == 5 && choice_symbol == 21, $sformatf(
                "weak early match: chosen %0d at symbol %0d", choice_hyp, choice_symbol));
    // The same one symbol early with one data symbol
    s.synthetic_end[13] = 19;
    s.data_symbols = 1;
    run_burst(s, 5, "complete");
    expected_choice(found, choice_hyp, choice_symbol, choice_cycle, first_hyp, last_verdict);
    expect_true(
        found && choice_hyp == 5 && choice_symbol == 21, $sformatf(
        "weak early match, one data symbol: chosen %0d at symbol %0d", choice_hyp, choice_symbol));
    // An early match on hypothesis 13 while hypothesis 5 peaks on the word with two errors, above
    // the limit but with a correlation above half its energy, and the word on hypothesis 9 later
    s = default_scenario();
    s.synthetic = 1;
    s.uw_len = 12;
    s.max_err = 1;
    s.synthetic_end[13] = 19;
    s.synthetic_mag[13] = 10;
    s.synthetic_flips[13] = 1;
    s.synthetic_end[5] = 20;
    s.synthetic_mag[5] = 20;
    s.synthetic_flips[5] = 2;
    s.synthetic_end[9] = 24;
    s.synthetic_mag[9] = 16;
    s.boundary = 9;
    s.preamble = 25 - s.uw_len;
    run_burst(s, 9, "complete");
    expected_choice(found, choice_hyp, choice_symbol, choice_cycle, first_hyp, last_verdict);
    expect_true(found && choice_hyp == 9 && choice_symbol == 24, $sformatf(
                "far match, peak misses: chosen %0d at symbol %0d", choice_hyp, choice_symbol));
    // The peak on hypothesis 5 misses the word by three weak decisions and hypothesis 4 beside it
    // matches
    s = default_scenario();
    s.synthetic = 1;
    s.uw_len = 12;
    s.max_err = 1;
    s.synthetic_end[5] = 21;
    s.synthetic_mag[5] = 20;
    s.synthetic_flips[5] = 3;
    s.synthetic_end[4] = 21;
    s.synthetic_mag[4] = 12;
    s.boundary = 4;
    s.preamble = 22 - s.uw_len;
    run_burst(s, 4, "complete");
    expected_choice(found, choice_hyp, choice_symbol, choice_cycle, first_hyp, last_verdict);
    expect_true(found && choice_hyp == 4 && choice_symbol == 21, $sformatf(
                "neighbour of a missed peak: chosen %0d at symbol %0d", choice_hyp, choice_symbol));
    // Second-bit errors above the limit in DQPSK are a miss
    s = default_scenario();
    s.dqpsk = 1;
    s.max_err = 1;
    s.flips = 2;
    s.flip_second_only = 1;
    s.uw_timeout = 60;
    run_burst(s, -1, "uw_miss");
  endtask

  task automatic case_miss();
    scenario_t s;
    s = default_scenario();
    s.send_uw = 0;
    s.uw_timeout = 40;
    run_burst(s, -1, "uw_miss");
    s.dqpsk = 1;
    s.sf = 32;
    s.uw_timeout = 25;
    run_burst(s, -1, "uw_miss");
  endtask

  task automatic case_data();
    scenario_t s;
    s = default_scenario();
    s.data_symbols = 300;
    s.extra_data = 5;
    s.boundary = 7;
    run_burst(s, 7, "complete");
    s.dqpsk = 1;
    s.sf = 32;
    s.boundary = 6;
    s.data_symbols = 77;
    s.code_period = 31;
    run_burst(s, 3, "complete");
    s.sf = 8;
    s.boundary = 5;
    s.data_symbols = 1;
    run_burst(s, 5, "complete");
    // A symbol frame that puts data symbol 0 ahead of the first new chip
    s = default_scenario();
    s.future = 1;
    s.boundary = 13;
    run_burst(s, 13, "complete");
  endtask

  task automatic case_tail();
    scenario_t s;
    // Three data symbols at SF 64, each decided 24 chips before its end
    s = default_scenario();
    s.sf = 64;
    s.boundary = 20;
    s.data_symbols = 3;
    s.early_chips = 24;
    run_burst(s, 5, "complete");
    // Five DQPSK data symbols, each decided 6 chips early at SF 16
    s = default_scenario();
    s.dqpsk = 1;
    s.boundary = 9;
    s.data_symbols = 5;
    s.early_chips = 6;
    run_burst(s, 9, "complete");
  endtask

  task automatic case_truncate();
    scenario_t s;
    s = default_scenario();
    s.data_symbols = 60;
    s.cut_kind = CUT_ABORT_DATA;
    s.cut_at = 25;
    run_burst(s, 0, "aborted");
    s.cut_kind = CUT_REACQ_DATA;
    s.cut_at   = 31;
    s.boundary = 3;
    run_burst(s, 3, "truncated");
    s.cut_kind = CUT_OVERFLOW;
    s.cut_at   = 18;
    s.boundary = 11;
    run_burst(s, 11, "truncated");
    s.cut_kind = CUT_ABORT_UW;
    s.cut_at   = 40;
    s.boundary = 2;
    run_burst(s, -1, "aborted");
    s.cut_kind = CUT_REACQ_UW;
    s.cut_at   = 30;
    run_burst(s, -1, "truncated");
  endtask

  task automatic case_drift();
    scenario_t s;
    // Long symbols and a slow chip clock: the stamp must use the measured chip period
    s = default_scenario();
    s.sf = 256;
    s.preamble = 6;
    s.uw_len = 12;
    s.period = 129;
    s.boundary = 64;
    s.data_symbols = 8;
    s.cmd_latency = 30;
    run_burst(s, 4, "complete");
    s.period   = 127;
    s.boundary = 160;
    run_burst(s, 10, "complete");
  endtask

  task automatic case_late();
    scenario_t s;
    // The frame takes effect 600 chips into the only data symbol, before the
    // first period record, so that chip alone carries the stamp
    s = default_scenario();
    s.sf = 1000;
    s.preamble = 4;
    s.uw_len = 12;
    s.period = 129;
    s.boundary = 125;
    s.data_symbols = 1;
    s.cmd_latency = 30;
    s.late_chips = 600;
    run_burst(s, 2, "complete");
    s.period = 127;
    s.late_chips = 900;
    run_burst(s, 2, "complete");
    // Two data symbols, so the last data symbol start follows the late chip
    s.period = 129;
    s.data_symbols = 2;
    s.late_chips = 400;
    run_burst(s, 2, "complete");
  endtask

  task automatic case_track();
    scenario_t s;
    // Frame one chip early, corrected at data symbol 5
    s = default_scenario();
    s.boundary = 6;
    s.frame_error = -1;
    s.correct_at = 5;
    run_burst(s, 6, "complete");
    // One chip late, corrected at data symbol 9 of 12
    s.dqpsk = 1;
    s.boundary = 11;
    s.data_symbols = 12;
    s.frame_error = 1;
    s.correct_at = 9;
    run_burst(s, 11, "complete");
    // Three chips late at SF 32, one chip per symbol from data symbol 2
    s = default_scenario();
    s.sf = 32;
    s.boundary = 8;
    s.data_symbols = 40;
    s.frame_error = 3;
    s.correct_at = 2;
    run_burst(s, 4, "complete");
    // Seven chips early at SF 200, with a chip period of 129/64 samples
    s = default_scenario();
    s.sf = 200;
    s.preamble = 4;
    s.uw_len = 12;
    s.boundary = 50;
    s.data_symbols = 16;
    s.period = 129;
    s.cmd_latency = 30;
    s.frame_error = -7;
    s.correct_at = 3;
    run_burst(s, 4, "complete");
    // One chip late, corrected on the start chip of the last data symbol,
    // which then starts at its chip 1
    s = default_scenario();
    s.boundary = 3;
    s.data_symbols = 12;
    s.frame_error = 1;
    s.correct_at = 11;
    s.step_chip = 0;
    run_burst(s, 3, "complete");
    // The same two symbols before the end
    s.boundary   = 9;
    s.correct_at = 9;
    run_burst(s, 9, "complete");
    // Aborted after the correction: the stamp of the latest data symbol start
    s = default_scenario();
    s.boundary = 2;
    s.data_symbols = 60;
    s.frame_error = 1;
    s.correct_at = 4;
    s.cut_kind = CUT_ABORT_DATA;
    s.cut_at = 30;
    run_burst(s, 2, "aborted");
  endtask

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "hypotheses";
    $display("tb_burst: case %s", test_case);
    cfg = '0;
    ctrl = '0;
    ctrl.enable = 1'b1;
    dwell_event = '0;
    dwell_state = CH_SEARCH;
    main_finger = '0;
    overflow_model = 0;
    delivered_model = 0;
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(5);
    expect_true(!burst_event.in_burst && seq == 0, "state after reset");

    case (test_case)
      "hypotheses": case_hypotheses();
      "wrap":       case_wrap();
      "errors":     case_errors();
      "miss":       case_miss();
      "rule":       case_rule();
      "data":       case_data();
      "truncate":   case_truncate();
      "drift":      case_drift();
      "track":      case_track();
      "late":       case_late();
      "tail":       case_tail();
      default: begin
        $display("TEST FAILED: unknown case %s", test_case);
        $finish;
      end
    endcase

    wait_cycles(10);
    $display("tb_burst: %0d bursts, %0d checks, %0d errors, %0d cycles", bursts, checks, errors,
             cyc);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
