// Code generator testbench

module tb_code;
  import snf_pkg::*;

  localparam int STORED_JUMP_CYCLES = 20;
  localparam int JUMP_BOUND = 128;
  localparam int SEQ_MAX = 1 << CODE_PHASE_W;
  localparam int MAX_REPORTS = 20;
  localparam int CMD_TIMEOUT = 400;

  typedef struct {
    bit stored;
    int degree;
    int period;
    int sf;
    int cycles;
    int gap_percent;
    int ref_percent;
    int cmd_percent;
    int sym_percent;
    int jump_weight;
    int copy_weight;
    int slew_weight;
    int reset_weight;
    bit write_after;
    bit update_in_jump;
    bit full_rate;
    int write_percent;
    int strobe_percent;
    bit upper_bits;
    int min_copy_chains;
    int min_copy_crossings;
    int min_copy_snoops;
  } phase_t;

  typedef struct {
    int                   phase;
    int                   chip_in_sym;
    bit [SYM_INDEX_W-1:0] sym_index;
    longint               slew;
  } gen_model_t;

  typedef enum int {
    S_RESET,
    S_SETUP,
    S_WRITE,
    S_UPDATE,
    S_RUN,
    S_DRAIN,
    S_DONE
  } stage_e;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  // Device under test
  cfg_t                             cfg;
  logic                             cfg_update;
  code_write_t                      code_write;
  logic           [NUM_FINGERS-1:0] strobe;
  gen_cmd_t                         cmd;
  logic                             cmd_valid;
  logic                             cmd_ready;
  sym_phase_cmd_t                   sym_phase;
  logic                             ref_req;
  ref_chips_t                       ref_chips;
  code_chip_t     [   NUM_GENS-1:0] chip;

  snf_code u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_cfg_update(cfg_update),
      .i_code_write(code_write),
      .i_strobe    (strobe),
      .i_cmd       (cmd),
      .i_cmd_valid (cmd_valid),
      .o_cmd_ready (cmd_ready),
      .i_sym_phase (sym_phase),
      .i_ref_req   (ref_req),
      .o_ref       (ref_chips),
      .o_chip      (chip)
  );

  // Test plan
  phase_t plan      [$];
  string  test_name;
  int     seed;

  function automatic phase_t make_phase(bit stored, int degree, int period, int sf, int cycles);
    phase_t p;
    p.stored = stored;
    p.degree = degree;
    p.period = period;
    p.sf = sf;
    p.cycles = cycles;
    p.gap_percent = 30;
    p.ref_percent = 30;
    p.cmd_percent = 2;
    p.sym_percent = 1;
    p.jump_weight = 1;
    p.copy_weight = 2;
    p.slew_weight = 4;
    p.reset_weight = 1;
    p.write_after = 1'b0;
    p.update_in_jump = 1'b0;
    p.full_rate = 1'b0;
    p.write_percent = 0;
    p.strobe_percent = 0;
    p.upper_bits = 1'b0;
    p.min_copy_chains = 0;
    p.min_copy_crossings = 0;
    p.min_copy_snoops = 0;
    return p;
  endfunction

  // Add a phase with strobes every cycle and one with random gaps
  task automatic add_pair(bit stored, int degree, int period, int sf, int cycles);
    phase_t p;
    p = make_phase(stored, degree, period, sf, cycles);
    p.gap_percent = 0;
    plan.push_back(p);
    p = make_phase(stored, degree, period, sf, cycles);
    p.gap_percent = 45;
    plan.push_back(p);
  endtask

  // Add a phase of back-to-back commands, mostly copies
  task automatic add_copies(bit stored, int degree, int period, int sf, int cycles);
    phase_t p;
    p = make_phase(stored, degree, period, sf, cycles);
    p.cmd_percent = 70;
    p.copy_weight = 20;
    p.slew_weight = 6;
    p.sym_percent = 10;
    p.ref_percent = 60;
    p.min_copy_chains = cycles / 60;
    if (stored) begin
      p.write_percent = 40;
      p.strobe_percent = 50;
      p.min_copy_crossings = cycles / 300;
      p.min_copy_snoops = cycles / 1000;
    end
    plan.push_back(p);
  endtask

  // Add a phase of heavy jumps
  task automatic add_jumps(int degree, int period, int sf, int cycles);
    phase_t p;
    p = make_phase(1'b0, degree, period, sf, cycles);
    p.cmd_percent = 5;
    p.jump_weight = 6;
    plan.push_back(p);
  endtask

  task automatic build_plan();
    phase_t p;
    case (test_name)
      "gold_d5_p31_sf7": begin
        add_pair(1'b0, 5, 31, 7, 30000);
      end
      "gold_period_short": begin
        add_pair(1'b0, 5, 20, 4, 15000);
        add_pair(1'b0, 7, 50, 16, 15000);
        add_pair(1'b0, 10, 7, 3, 10000);
        add_pair(1'b0, 5, 1, 4, 5000);
        add_pair(1'b0, 5, 2, 7, 5000);
      end
      "gold_period_equal": begin
        add_pair(1'b0, 7, 127, 16, 15000);
        add_pair(1'b0, 2, 3, 1, 10000);
        add_pair(1'b0, 12, 4095, 1000, 20000);
      end
      "gold_period_long": begin
        add_pair(1'b0, 5, 100, 7, 15000);
        add_pair(1'b0, 7, 300, 1000, 15000);
        add_pair(1'b0, 3, 50, 4, 10000);
        add_pair(1'b0, 4, 1000, 16, 15000);
      end
      "gold_sf": begin
        add_pair(1'b0, 9, 511, 4, 10000);
        add_pair(1'b0, 9, 511, 16, 10000);
        add_pair(1'b0, 9, 511, 1000, 20000);
        add_pair(1'b0, 9, 511, 65536, 20000);
        add_pair(1'b0, 9, 511, 1, 10000);
      end
      "jump_d5": begin
        add_jumps(5, 31, 7, 30000);
        add_jumps(5, 200, 16, 30000);
      end
      "jump_d10": begin
        add_jumps(10, 1023, 16, 40000);
        add_jumps(10, 5000, 4, 30000);
      end
      "jump_d18": begin
        add_jumps(18, 262143, 1000, 40000);
      end
      "jump_d24": begin
        add_jumps(24, 16777215, 65536, 40000);
      end
      "stored_4096": begin
        p = make_phase(1'b1, 0, 4096, 4, 40000);
        p.gap_percent = 0;
        p.ref_percent = 90;
        p.slew_weight = 10;
        plan.push_back(p);
        add_pair(1'b1, 0, 4096, 16, 20000);
      end
      "stored_short": begin
        add_pair(1'b1, 0, 65, 7, 10000);
        add_pair(1'b1, 0, 129, 4, 10000);
        add_pair(1'b1, 0, 1, 4, 4000);
        add_pair(1'b1, 0, 63, 16, 8000);
        add_pair(1'b1, 0, 64, 16, 8000);
        add_pair(1'b1, 0, 128, 1000, 8000);
        add_pair(1'b1, 0, 3000, 7, 15000);
        add_pair(1'b1, 0, 4095, 65536, 15000);
      end
      "stored_full_rate": begin
        p = make_phase(1'b1, 0, 4096, 16, 30000);
        p.full_rate = 1'b1;
        p.gap_percent = 0;
        p.ref_percent = 100;
        p.cmd_percent = 10;
        plan.push_back(p);
        p = make_phase(1'b1, 0, 4033, 7, 30000);
        p.full_rate = 1'b1;
        p.gap_percent = 0;
        p.ref_percent = 100;
        p.cmd_percent = 10;
        plan.push_back(p);
      end
      "stored_live_write": begin
        p = make_phase(1'b1, 0, 4096, 16, 30000);
        p.write_percent = 5;
        p.ref_percent = 90;
        p.gap_percent = 0;
        plan.push_back(p);
        p = make_phase(1'b1, 0, 130, 7, 20000);
        p.write_percent = 5;
        plan.push_back(p);
      end
      "stored_live_strobes": begin
        p = make_phase(1'b1, 0, 4096, 16, 30000);
        p.write_percent = 5;
        p.strobe_percent = 80;
        p.ref_percent = 90;
        p.gap_percent = 0;
        plan.push_back(p);
        p = make_phase(1'b1, 0, 130, 7, 20000);
        p.write_percent = 10;
        p.strobe_percent = 80;
        plan.push_back(p);
      end
      "stored_jump": begin
        p = make_phase(1'b1, 0, 4096, 16, 30000);
        p.cmd_percent = 5;
        p.jump_weight = 6;
        plan.push_back(p);
        p = make_phase(1'b1, 0, 193, 7, 30000);
        p.cmd_percent = 5;
        p.jump_weight = 6;
        plan.push_back(p);
      end
      "stored_write_after": begin
        p = make_phase(1'b1, 0, 4096, 16, 15000);
        p.write_after = 1'b1;
        plan.push_back(p);
        p = make_phase(1'b1, 0, 100, 7, 15000);
        p.write_after = 1'b1;
        plan.push_back(p);
      end
      "slew": begin
        p = make_phase(1'b0, 11, 2047, 16, 40000);
        p.cmd_percent = 6;
        p.slew_weight = 12;
        plan.push_back(p);
        p = make_phase(1'b1, 0, 4096, 16, 40000);
        p.cmd_percent = 6;
        p.slew_weight = 12;
        p.gap_percent = 0;
        plan.push_back(p);
      end
      "sym_phase": begin
        p = make_phase(1'b0, 7, 127, 7, 20000);
        p.sym_percent = 20;
        plan.push_back(p);
        p = make_phase(1'b0, 13, 8191, 1000, 20000);
        p.sym_percent = 20;
        plan.push_back(p);
        p = make_phase(1'b1, 0, 4000, 65536, 20000);
        p.sym_percent = 20;
        plan.push_back(p);
        p = make_phase(1'b0, 5, 31, 1, 10000);
        p.sym_percent = 20;
        plan.push_back(p);
      end
      "acq_ref": begin
        p = make_phase(1'b0, 10, 1023, 16, 30000);
        p.ref_percent = 95;
        plan.push_back(p);
        p = make_phase(1'b1, 0, 1024, 16, 30000);
        p.ref_percent = 95;
        plan.push_back(p);
        p = make_phase(1'b1, 0, 65, 4, 10000);
        p.ref_percent = 95;
        plan.push_back(p);
      end
      "copy_chain": begin
        add_copies(1'b0, 7, 100, 7, 20000);
        add_copies(1'b1, 0, 4096, 16, 30000);
        add_copies(1'b1, 0, 130, 4, 20000);
      end
      "gold_upper_bits": begin
        p = make_phase(1'b0, 5, 31, 7, 15000);
        p.upper_bits = 1'b1;
        plan.push_back(p);
        p = make_phase(1'b0, 10, 1023, 16, 20000);
        p.upper_bits = 1'b1;
        p.cmd_percent = 5;
        p.jump_weight = 6;
        plan.push_back(p);
        p = make_phase(1'b0, 2, 3, 1, 5000);
        p.upper_bits = 1'b1;
        plan.push_back(p);
      end
      "cfg_reload": begin
        for (int i = 0; i < 3; i++) begin
          p = make_phase(1'b0, 6 + i, 40 + 37 * i, 7, 8000);
          p.update_in_jump = 1'b1;
          plan.push_back(p);
          p = make_phase(1'b1, 0, 500 + 1000 * i, 16, 8000);
          p.update_in_jump = 1'b1;
          p.write_after = 1'b1;
          plan.push_back(p);
        end
      end
      default: begin
        $display("TEST FAILED: unknown test '%s'", test_name);
        $finish;
      end
    endcase
  endtask

  // Reference model of the sequences
  bit                     seq_a        [   SEQ_MAX];
  bit                     seq_b        [   SEQ_MAX];
  logic [CODE_WORD_W-1:0] code_model   [CODE_WORDS];
  bit                     m_configured;
  bit                     m_stored;
  int                     m_period;
  int                     m_sf;
  int                     m_degree;

  // Build a and b, then a xor b in seq_a, straight from the recurrence
  task automatic build_gold(int degree, int period, logic [LFSR_W-1:0] poly_a,
                            logic [LFSR_W-1:0] fill_a, logic [LFSR_W-1:0] poly_b,
                            logic [LFSR_W-1:0] fill_b);
    int taps_a  [LFSR_W];
    int taps_b  [LFSR_W];
    int count_a;
    int count_b;
    int length;
    bit value;

    count_a = 0;
    count_b = 0;
    for (int i = 0; i < degree; i++) begin
      if (poly_a[i]) begin
        taps_a[count_a] = i;
        count_a++;
      end
      if (poly_b[i]) begin
        taps_b[count_b] = i;
        count_b++;
      end
    end
    length = (period > degree) ? period : degree;
    for (int n = 0; n < degree; n++) begin
      seq_a[n] = fill_a[n];
      seq_b[n] = fill_b[n];
    end
    for (int n = degree; n < length; n++) begin
      value = 1'b0;
      for (int t = 0; t < count_a; t++) value ^= seq_a[n-degree+taps_a[t]];
      seq_a[n] = value;
      value = 1'b0;
      for (int t = 0; t < count_b; t++) value ^= seq_b[n-degree+taps_b[t]];
      seq_b[n] = value;
    end
    for (int n = 0; n < period; n++) seq_a[n] ^= seq_b[n];
  endtask

  function automatic bit chip_at(int phase);
    if (m_stored) return code_model[phase>>6][phase&63];
    return seq_a[phase];
  endfunction

  // Jump latency: a square of ceil(d/6) cycles for every bit of P - 1, or the first 2d - 1 chips
  // when that takes longer, then four cycles to convert and load
  function automatic int jump_latency();
    int bits;
    int work;
    if (m_stored) return STORED_JUMP_CYCLES;
    bits = 1;
    while (bits < CODE_PHASE_W && ((m_period - 1) >> bits) != 0) bits++;
    work = bits * ((m_degree + 5) / 6);
    if (2 * m_degree - 1 > work) work = 2 * m_degree - 1;
    return work + 4;
  endfunction

  // Generator models
  gen_model_t       model            [NUM_GENS];
  bit               sym_pending;
  int               sym_delta;
  int               sym_offset;
  bit               jump_active;
  int               jump_age;
  int               jump_target;
  int               jump_phase;
  int               jump_cycles;
  bit               ref_expect;
  bit         [1:0] ref_expect_chips;

  function automatic gen_model_t zero_state();
    gen_model_t s;
    s.phase = 0;
    s.chip_in_sym = 0;
    s.sym_index = '0;
    s.slew = 0;
    return s;
  endfunction

  // Counters
  int unsigned checks;
  int unsigned errors;
  int unsigned cycle;
  int unsigned ref_checks;
  int unsigned jump_count;
  int unsigned op_count             [8];
  int unsigned sym_count;
  int unsigned max_jump_latency;
  int unsigned jump_accept_cycle;
  int unsigned full_rate_cycles;
  int unsigned abort_count;
  int unsigned phase_full_rate;
  int unsigned phase_copy_chains;
  int unsigned phase_copy_crossings;
  int unsigned phase_copy_snoops;
  int unsigned last_copy_cycle;
  int          last_copy_target;
  int unsigned watchdog_limit;

  task automatic fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  task automatic check_value(string what, int gen, longint got, longint expected);
    checks++;
    if (got != expected) begin
      fail($sformatf("gen %0d %s is %0d, expected %0d", gen, what, got, expected));
    end
  endtask

  // Compare the outputs of this cycle with the model
  task automatic check_outputs();
    bit expect_ready;

    expect_ready = !jump_active && !cfg_update;
    checks++;
    if (cmd_ready !== expect_ready)
      fail($sformatf("o_cmd_ready %b, expected %b", cmd_ready, expect_ready));

    checks++;
    if (ref_chips.valid !== ref_expect)
      fail($sformatf("o_ref.valid %b, expected %b", ref_chips.valid, ref_expect));
    if (ref_expect && m_configured) begin
      checks++;
      ref_checks++;
      if (ref_chips.chips !== ref_expect_chips) begin
        fail($sformatf("o_ref.chips %b, expected %b", ref_chips.chips, ref_expect_chips));
      end
    end

    if (!m_configured) return;
    for (int g = 0; g < NUM_GENS; g++) begin
      check_value("epoch", g, longint'(chip[g].epoch), longint'(model[g].phase));
      check_value("chip_in_sym", g, longint'(chip[g].chip_in_sym), longint'(model[g].chip_in_sym));
      check_value("sym_index", g, longint'(chip[g].sym_index), longint'(model[g].sym_index));
      if (!cfg_update) begin
        check_value("chip", g, longint'(chip[g].chip), longint'(chip_at(model[g].phase)));
        check_value("sym_start", g, longint'(chip[g].sym_start),
                    longint'(model[g].chip_in_sym == 0));
        check_value("sym_mid", g, longint'(chip[g].sym_mid),
                    longint'(model[g].chip_in_sym == m_sf / 2));
      end
    end
  endtask

  // Advance the model by the inputs of this cycle
  task automatic advance(bit accepted);
    gen_model_t next[NUM_GENS];
    bit frozen;
    int steps;
    int total;
    int shifted;
    int wraps;
    int full_steps;

    // Reference chips of this cycle
    ref_expect = ref_req;
    if (m_configured && m_period > 0) begin
      ref_expect_chips[0] = chip_at(model[GEN_ACQ].phase);
      ref_expect_chips[1] = chip_at((model[GEN_ACQ].phase + 1) % m_period);
    end

    // Stored code writes
    if (code_write.valid) begin
      code_model[code_write.addr] =
          code_merge(code_model[code_write.addr], code_write.data, code_write.strb);
    end

    // Configuration update reloads every generator
    if (cfg_update) begin
      m_configured = 1'b1;
      m_stored = cfg.stored_code;
      m_period = int'(cfg.code_period);
      m_sf = int'(cfg.sf);
      m_degree = int'(cfg.lfsr_degree);
      if (!m_stored) begin
        build_gold(m_degree, m_period, cfg.lfsr_a_poly, cfg.lfsr_a_fill, cfg.lfsr_b_poly,
                   cfg.lfsr_b_fill);
      end
      for (int g = 0; g < NUM_GENS; g++) model[g] = zero_state();
      if (jump_active) abort_count++;
      jump_active = 1'b0;
      sym_pending = sym_phase.valid;
      sym_delta   = int'(sym_phase.delta);
      sym_offset  = int'(sym_phase.index_offset);
      return;
    end
    if (!m_configured) return;

    // Own steps, counters and the symbol phase command
    for (int g = 0; g < NUM_GENS; g++) begin
      next[g] = model[g];
      frozen = (jump_active && jump_target == g) ||
          (accepted && cmd.op == GEN_JUMP && int'(cmd.gen) == g);
      if (frozen) continue;
      steps = 0;
      if (g == GEN_ACQ) begin
        if (ref_req) begin
          steps = 2;
        end else if (model[g].slew > 0 && !(accepted && cmd.op == GEN_SLEW && int'(cmd.gen) == g)) begin
          steps = (model[g].slew >= 2) ? 2 : 1;
          next[g].slew -= longint'(steps);
        end
      end else if (accepted && cmd.op == GEN_SLEW && int'(cmd.gen) == g) begin
        steps = int'(strobe[g]);
      end else if (model[g].slew > 0) begin
        if (strobe[g]) begin
          steps = 2;
          next[g].slew -= 1;
        end else begin
          steps = (model[g].slew >= 2) ? 2 : 1;
          next[g].slew -= longint'(steps);
        end
      end else if (model[g].slew < 0) begin
        if (strobe[g]) next[g].slew += 1;
      end else begin
        steps = int'(strobe[g]);
      end

      next[g].phase = (model[g].phase + steps) % m_period;
      total = model[g].chip_in_sym + steps;
      wraps = total / m_sf;
      next[g].chip_in_sym = total % m_sf;
      next[g].sym_index = model[g].sym_index + SYM_INDEX_W'(wraps);
      if (sym_pending) begin
        shifted = next[g].chip_in_sym - sym_delta;
        wraps = (shifted < 0) ? -1 : (shifted >= m_sf) ? 1 : 0;
        next[g].chip_in_sym = shifted - wraps * m_sf;
        next[g].sym_index = next[g].sym_index + SYM_INDEX_W'(sym_offset + wraps);
      end
    end

    // Count cycles with every generator at two chips
    full_steps = 0;
    for (int g = 0; g < NUM_GENS; g++) begin
      if (next[g].phase == (model[g].phase + 2) % m_period) full_steps++;
    end
    if (full_steps == NUM_GENS) begin
      full_rate_cycles++;
      phase_full_rate++;
    end

    // Count copies from a generator copied in the cycle before, from one that
    // moves into a new word, and from one whose buffered words are written
    if (accepted && cmd.op == GEN_COPY) begin
      int source;
      int word;
      source = int'(cmd.source);
      word   = next[source].phase / CODE_WORD_W;
      if (last_copy_cycle + 1 == cycle && last_copy_target == source) phase_copy_chains++;
      if (m_stored && word != model[source].phase / CODE_WORD_W) phase_copy_crossings++;
      if (m_stored && code_write.valid &&
          (int'(code_write.addr) == word ||
           int'(code_write.addr) == ((word + 1) * CODE_WORD_W >= m_period ? 0 : word + 1))) begin
        phase_copy_snoops++;
      end
      last_copy_cycle  = cycle;
      last_copy_target = int'(cmd.gen);
    end

    // Command of this cycle
    if (accepted) begin
      op_count[cmd.op]++;
      case (cmd.op)
        GEN_COPY:  next[cmd.gen] = next[cmd.source];
        GEN_SLEW:  next[cmd.gen].slew = model[cmd.gen].slew + longint'(cmd.slew);
        GEN_RESET: next[cmd.gen] = zero_state();
        default:   ;
      endcase
    end

    // Jump engine
    if (jump_active) begin
      if (jump_age == jump_cycles - 2) begin
        next[jump_target] = zero_state();
        next[jump_target].phase = jump_phase;
        jump_active = 1'b0;
        if (cycle + 1 - jump_accept_cycle > max_jump_latency) begin
          max_jump_latency = cycle + 1 - jump_accept_cycle;
        end
        checks++;
        if (cycle + 1 - jump_accept_cycle > JUMP_BOUND) fail("jump over its bound");
      end else begin
        jump_age++;
      end
    end
    if (accepted && cmd.op == GEN_JUMP) begin
      jump_active = 1'b1;
      jump_age = 0;
      jump_target = int'(cmd.gen);
      jump_phase = int'(cmd.phase);
      jump_cycles = jump_latency();
      jump_accept_cycle = cycle;
      jump_count++;
    end

    sym_pending = sym_phase.valid;
    sym_delta   = int'(sym_phase.delta);
    sym_offset  = int'(sym_phase.index_offset);
    if (sym_phase.valid) sym_count++;
    for (int g = 0; g < NUM_GENS; g++) model[g] = next[g];
  endtask

  // Stimulus
  stage_e stage;
  int     phase_index;
  int     stage_count;
  int     cmd_age;
  int     ref_burst;
  phase_t current;
  cfg_t   cfg_next;

  function automatic logic [LFSR_W-1:0] random_bits(int degree);
    logic [LFSR_W-1:0] value;
    do begin
      value = LFSR_W'($urandom());
      for (int i = degree; i < LFSR_W; i++) value[i] = 1'b0;
    end while (value == '0);
    return value;
  endfunction

  // Random bits at the degree and above, at least one of them set
  function automatic logic [LFSR_W-1:0] upper_bits(int degree);
    logic [LFSR_W-1:0] value;
    do begin
      value = LFSR_W'($urandom());
      for (int i = 0; i < degree; i++) value[i] = 1'b0;
    end while (value == '0);
    return value;
  endfunction

  function automatic logic [CODE_WORD_W-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  // Pick the configuration of the next phase
  task automatic setup_phase();
    current = plan[phase_index];
    phase_full_rate = 0;
    phase_copy_chains = 0;
    phase_copy_crossings = 0;
    phase_copy_snoops = 0;
    cfg_next = cfg;
    cfg_next.stored_code = current.stored;
    cfg_next.code_period = CODE_PHASE_W'(current.period);
    cfg_next.sf = SF_W'(current.sf);
    if (current.stored) begin
      cfg_next.lfsr_degree = 5'd2;
    end else begin
      cfg_next.lfsr_degree = 5'(current.degree);
      cfg_next.lfsr_a_poly = random_bits(current.degree);
      cfg_next.lfsr_b_poly = random_bits(current.degree);
      if ($urandom_range(1) == 0) cfg_next.lfsr_a_poly[current.degree-1] = 1'b1;
      if ($urandom_range(1) == 0) cfg_next.lfsr_b_poly[current.degree-1] = 1'b1;
      cfg_next.lfsr_a_fill = random_bits(current.degree);
      cfg_next.lfsr_b_fill = random_bits(current.degree);
      if (current.upper_bits) begin
        cfg_next.lfsr_a_poly |= upper_bits(current.degree);
        cfg_next.lfsr_b_poly |= upper_bits(current.degree);
        cfg_next.lfsr_a_fill |= upper_bits(current.degree);
        cfg_next.lfsr_b_fill |= upper_bits(current.degree);
      end
    end
    $display("tb_code: phase %0d/%0d: %s P %0d SF %0d degree %0d, %0d cycles, gaps %0d%%",
             phase_index + 1, plan.size(), current.stored ? "stored" : "gold", current.period,
             current.sf, current.degree, current.cycles, current.gap_percent);
    if (current.upper_bits) begin
      $display("tb_code: polynomial and fill bits set at degree %0d and above", current.degree);
    end
  endtask

  function automatic gen_cmd_t random_command();
    gen_cmd_t c;
    int total;
    int pick;
    int size;

    c = '0;
    total = current.jump_weight + current.copy_weight + current.slew_weight + current.reset_weight;
    pick = int'($urandom_range(total - 1));
    c.gen = GEN_W'($urandom_range(NUM_GENS - 1));
    c.source = GEN_W'($urandom_range(NUM_GENS - 1));
    if (current.full_rate) begin
      c.op   = GEN_SLEW;
      c.slew = (CODE_PHASE_W + 1)'($urandom_range(8000, 2000));
    end else if (pick < current.jump_weight) begin
      c.op = GEN_JUMP;
      c.phase = CODE_PHASE_W'($urandom() % 32'(current.period));
    end else if (pick < current.jump_weight + current.copy_weight) begin
      c.op = GEN_COPY;
    end else if (pick < total - current.reset_weight) begin
      c.op = GEN_SLEW;
      size = int'($urandom_range(99));
      if (size < 50) c.slew = (CODE_PHASE_W + 1)'(int'($urandom_range(16)) - 8);
      else if (size < 75) c.slew = (CODE_PHASE_W + 1)'(int'($urandom_range(400)) - 100);
      else c.slew = (CODE_PHASE_W + 1)'($urandom_range(3000));
      if (c.gen == GEN_W'(GEN_ACQ) && c.slew < 0) c.slew = -c.slew;
    end else begin
      c.op = GEN_RESET;
    end
    return c;
  endfunction

  // Drive the inputs of the next cycle
  task automatic drive(bit accepted);
    bit run;
    bit blocked;
    gen_cmd_t next_cmd;
    bit next_valid;
    sym_phase_cmd_t next_sym;

    cfg_update <= 1'b0;
    code_write <= '0;
    next_cmd = cmd;
    next_valid = cmd_valid && !accepted;
    next_sym = '0;
    run = (stage == S_RUN);

    if (next_valid) begin
      cmd_age++;
      if (cmd_age > CMD_TIMEOUT) begin
        fail("command not accepted in time");
        cmd_age = 0;
      end
    end else begin
      cmd_age = 0;
      if (run && int'($urandom_range(99)) < current.cmd_percent) begin
        next_cmd   = random_command();
        next_valid = 1'b1;
      end
    end

    for (int f = 0; f < NUM_FINGERS; f++) begin
      blocked = (jump_active && jump_target == f) ||
          (next_valid && next_cmd.op == GEN_JUMP && int'(next_cmd.gen) == f);
      strobe[f] <= run && !blocked && (int'($urandom_range(99)) >= current.gap_percent);
    end

    blocked = (jump_active && jump_target == GEN_ACQ) ||
        (next_valid && next_cmd.op == GEN_JUMP && next_cmd.gen == GEN_W'(GEN_ACQ));
    if (ref_burst == 0) begin
      if (int'($urandom_range(99)) < current.ref_percent) ref_burst = int'($urandom_range(600)) + 1;
      else ref_burst = -int'($urandom_range(200)) - 1;
    end
    ref_req <= run && !blocked && (ref_burst > 0);
    if (ref_burst > 0) ref_burst--;
    else ref_burst++;

    if (run && int'($urandom_range(99)) < current.sym_percent) begin
      next_sym.valid = 1'b1;
      next_sym.delta = (SF_W + 1)'(int'($urandom_range(2 * current.sf - 2)) - (current.sf - 1));
      if ($urandom_range(1) == 0) next_sym.index_offset = SYM_INDEX_W'($urandom());
      else next_sym.index_offset = SYM_INDEX_W'(int'($urandom_range(6)) - 3);
    end

    if (run && int'($urandom_range(99)) < current.write_percent) begin
      code_write <= '{
          valid: 1'b1,
          addr: CODE_ADDR_W'($urandom_range(CODE_WORDS - 1)),
          data: random_word(),
          strb: (int'($urandom_range(99)) < current.strobe_percent) ? 8'($urandom) : 8'hFF
      };
    end

    cmd <= next_cmd;
    cmd_valid <= next_valid;
    sym_phase <= next_sym;
  endtask

  // Script of the phases
  task automatic script(bit accepted);
    case (stage)
      S_RESET: begin
        stage_count++;
        if (stage_count == 4) rst_n <= 1'b1;
        if (stage_count == 6) stage = S_SETUP;
      end
      S_SETUP: begin
        setup_phase();
        stage_count = 0;
        stage = (current.stored && !current.write_after) ? S_WRITE : S_UPDATE;
      end
      S_WRITE: begin
        if (stage_count == CODE_WORDS) begin
          stage_count = 0;
          stage = current.write_after ? S_RUN : S_UPDATE;
        end
      end
      S_UPDATE: begin
        stage_count = 0;
        stage = (current.stored && current.write_after) ? S_WRITE : S_RUN;
      end
      S_RUN: begin
        stage_count++;
        if (stage_count >= current.cycles) begin
          if (current.full_rate) begin
            $display("tb_code: %0d cycles with all generators at two chips", phase_full_rate);
            checks++;
            if (phase_full_rate < int'(current.cycles / 4)) fail("full-rate stress not reached");
          end
          if (current.min_copy_chains > 0) begin
            $display(
                "tb_code: copies of a copy target %0d, in a word crossing %0d, with a write %0d",
                phase_copy_chains, phase_copy_crossings, phase_copy_snoops);
            checks++;
            if (phase_copy_chains < current.min_copy_chains ||
                phase_copy_crossings < current.min_copy_crossings ||
                phase_copy_snoops < current.min_copy_snoops) begin
              fail("copy stress not reached");
            end
          end
          stage_count = 0;
          stage = S_DRAIN;
        end
      end
      S_DRAIN: begin
        if (!(cmd_valid && !accepted)) begin
          if (current.update_in_jump && !(jump_active && jump_age > jump_cycles / 2)) begin
            stage_count++;
          end else begin
            phase_index++;
            stage = (phase_index < plan.size()) ? S_SETUP : S_DONE;
            if (stage == S_SETUP) begin
              setup_phase();
              stage_count = 0;
              stage = (current.stored && !current.write_after) ? S_WRITE : S_UPDATE;
            end
          end
        end
      end
      default: ;
    endcase

    drive(accepted);

    // Start a jump at the end of a phase that updates during one
    if (stage == S_DRAIN && current.update_in_jump && !jump_active && !(cmd_valid && !accepted)
        && stage_count > 2) begin
      cmd <= '{
          op: GEN_JUMP,
          gen: GEN_W'($urandom_range(NUM_GENS - 1)),
          source: '0,
          slew: '0,
          phase: CODE_PHASE_W'($urandom() % 32'(current.period))
      };
      cmd_valid <= 1'b1;
      strobe <= '0;
      ref_req <= 1'b0;
      stage_count = 0;
    end

    if (stage == S_WRITE) begin
      code_write <= '{
          valid: 1'b1,
          addr: CODE_ADDR_W'(stage_count),
          data: random_word(),
          strb: '1
      };
      stage_count++;
    end
    if (stage == S_UPDATE) begin
      cfg <= cfg_next;
      cfg_update <= 1'b1;
      strobe <= '0;
      ref_req <= 1'b0;
      sym_phase <= '0;
    end
  endtask

  // Main loop: check, advance the model, drive the next cycle. The model and
  // the script are testbench variables, updated in order with blocking writes.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    bit accepted;
    accepted = cmd_valid && cmd_ready;
    if (rst_n) begin
      check_outputs();
      advance(accepted);
    end
    cycle++;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog, %0d cycles", cycle);
      $finish;
    end
    if (stage == S_DONE) begin
      $display("tb_code: %0d checks (%0d reference pairs), %0d jumps (longest %0d cycles)", checks,
               ref_checks, jump_count, max_jump_latency);
      $display("tb_code: commands copy %0d slew %0d jump %0d reset %0d, %0d symbol phase",
               op_count[GEN_COPY], op_count[GEN_SLEW], op_count[GEN_JUMP], op_count[GEN_RESET],
               sym_count);
      $display("tb_code: %0d jumps cut short by a configuration update", abort_count);
      if (errors == 0 && checks > 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $finish;
    end
    script(accepted);
  end
  /* verilator lint_on BLKSEQ */

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "gold_d5_p31_sf7";
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_code: test %s, seed %0d", test_name, seed);
    build_plan();
    watchdog_limit = 1000;
    foreach (plan[i]) watchdog_limit += 2 * plan[i].cycles + 4 * CODE_WORDS + 1000;
    cfg = '0;
    cfg_update = 1'b0;
    code_write = '0;
    strobe = '0;
    cmd = '0;
    cmd_valid = 1'b0;
    sym_phase = '0;
    ref_req = 1'b0;
    stage = S_RESET;
    cycle = 0;
    checks = 0;
    errors = 0;
    phase_index = 0;
    stage_count = 0;
    m_configured = 1'b0;
    jump_active = 1'b0;
    sym_pending = 1'b0;
    last_copy_cycle = 0;
    last_copy_target = -1;
    ref_expect = 1'b0;
    ref_burst = 0;
    for (int w = 0; w < CODE_WORDS; w++) code_model[w] = '0;
  end

endmodule
