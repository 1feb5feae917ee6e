// Symbol unit bench

// Bench code samples and drives on clock edges with blocking assignments and
// does its bookkeeping in plain int arithmetic.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

module tb_symbol;
  import snf_pkg::*;

  localparam int MAX_SYMBOLS = 4096;
  localparam int MAX_PERIOD = 4096;
  localparam real TWO_PI = 6.283185307179586;
  localparam int HYP_LATENCY = 24;
  localparam int DATA_LATENCY = 31;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Device under test
  cfg_t                             cfg;
  wiped_chip_t    [NUM_FINGERS-1:0] wiped;
  finger_status_t [NUM_FINGERS-1:0] status;
  logic           [   FINGER_W-1:0] main_finger;
  timing_cmd_t                      timing_cmd;
  logic signed    [    ANGLE_W-1:0] afc_phase;
  hyp_decision_t                    hyp;
  data_decision_t                   data;
  diff_phase_t                      diff;
  sym_phase_cmd_t                   sym_phase;
  logic                             locked;

  snf_symbol u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_wiped        (wiped),
      .i_finger_status(status),
      .i_main_finger  (main_finger),
      .i_reacq        (1'b0),
      .i_timing_cmd   (timing_cmd),
      .i_afc_phase    (afc_phase),
      .o_hyp          (hyp),
      .o_data         (data),
      .o_diff         (diff),
      .o_sym_phase    (sym_phase),
      .o_locked       (locked)
  );

  // Scenario
  int unsigned seed;
  int sf;
  bit dqpsk;
  int period_x100;
  int fingers;
  int later_fingers;
  int burst_fingers;
  int ahead[NUM_FINGERS];
  int boundary;
  int preamble;
  int uw_len;
  int data_symbols;
  int amplitude;
  int noise;
  int noise1;
  bit noise1_in_word;
  int side1;
  int fold1;
  int path_window;
  int reacq_window;
  int code_period;
  int join_finger;
  int join_symbol;
  int main_index;
  int move_to;
  int move_symbol;
  bit moved;
  int gap_kind;
  int gap_symbol;
  int gap_length;
  bit expect_pull;
  int tolerance;
  int drift;
  int soft_shift;
  int max_cycles;
  int wipe_latency;
  int verbose;
  int bursts;
  int uw_extra;
  int hyp_shift;
  int fine_tolerance;
  int fine_anywhere;
  bit plain_search;
  bit fine_dump;
  int slip_every;
  int slip_symbol;
  int settle;
  int settle_updates;
  int exact_from;
  string dir;
  int fine_file;

  // Boundary bank dump, and the exact boundary at the end of the burst
  bit bank_dump;
  int bank_file;
  bit weight_dump;
  int weight_file;
  bit bank_exact;

  // Transmitted burst
  int total_symbols;
  int first_uw;
  int first_data;
  int bit0[MAX_SYMBOLS];
  int bit1[MAX_SYMBOLS];
  real symbol_phase[MAX_SYMBOLS];
  bit code[MAX_PERIOD];

  // Checks
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 25) $display("tb_symbol: ERROR [cycle %0d] %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // Count decision errors up to the allowance, for tests that run at a noise
  // level where a few wrong decisions are expected
  int decision_allowance;
  int decision_errors = 0;

  function automatic void check_decision(bit ok, string msg);
    if (!ok && decision_errors < decision_allowance) begin
      checks++;
      decision_errors++;
      $display("tb_symbol: [cycle %0d] decision error %0d of %0d allowed: %s", cycle,
               decision_errors, decision_allowance, msg);
    end else begin
      check(ok, msg);
    end
  endfunction

  // Allow wrong decisions on a named hypothesis off the boundary, apart from
  // the data decisions
  int hyp_allowance;
  int hyp_errors = 0;

  function automatic void check_hyp_decision(bit ok, string msg);
    if (!ok && hyp_errors < hyp_allowance) begin
      checks++;
      hyp_errors++;
      $display("tb_symbol: [cycle %0d] hypothesis decision error %0d of %0d allowed: %s", cycle,
               hyp_errors, hyp_allowance, msg);
    end else begin
      check_decision(ok, msg);
    end
  endfunction

  function automatic real gauss();
    real sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'($urandom_range(65535)) / 65536.0;
    return sum - 6.0;
  endfunction

  function automatic int floor_div(int a, int b);
    if (a >= 0) return a / b;
    return -((-a + b - 1) / b);
  endfunction

  function automatic int mod(int a, int b);
    return a - b * floor_div(a, b);
  endfunction

  // Build the burst
  task automatic make_burst();
    real phase = TWO_PI * real'($urandom_range(1023)) / 1024.0;
    total_symbols = 2 + preamble + uw_len + data_symbols + 24;
    first_uw = 1 + preamble;
    first_data = first_uw + uw_len;
    for (int k = 0; k < total_symbols; k++) begin
      bit0[k] = $urandom_range(1);
      bit1[k] = dqpsk ? $urandom_range(1) : 0;

      // Leave the fine timing nothing to measure before uw_found, so that the
      // alignment stays on the winner
      if (plain_search && k <= first_data + 1) begin
        bit0[k] = 0;
        bit1[k] = 0;
      end
      if (k > 0) begin
        if (dqpsk) begin
          case ({
            bit0[k][0], bit1[k][0]
          })
            2'b00:   phase += 0.0;
            2'b01:   phase += TWO_PI / 4.0;
            2'b11:   phase += TWO_PI / 2.0;
            default: phase -= TWO_PI / 4.0;
          endcase
        end else if (bit0[k] == 1) begin
          phase += TWO_PI / 2.0;
        end
      end
      symbol_phase[k] = phase;
    end
    for (int n = 0; n < code_period; n++) code[n] = 1'($urandom_range(1));
  endtask

  // Generator and finger models
  bit on[NUM_FINGERS];
  bit command_due = 1'b0;
  int command_delta;
  int command_offset;
  bit stopped;
  bit unlocked;
  longint search_gap_chip;
  int search_gap_length;
  int period_phase[NUM_FINGERS];
  longint next_chip[NUM_FINGERS];
  int gen_cis[NUM_FINGERS];
  int gen_sym[NUM_FINGERS];
  int gen_epoch[NUM_FINGERS];

  typedef struct {
    longint due_cycle;
    bit valid;
    int re;
    int im;
    int cis;
    int sym;
    longint chip;
  } wiped_t;

  wiped_t wipe_queue[NUM_FINGERS][$];
  longint delivered_chip[NUM_FINGERS];
  longint start_cycle[NUM_FINGERS][int];
  longint boundary_cycle[int];
  int boundaries = 0;
  bit delivered_valid[NUM_FINGERS];

  function automatic void advance(int f, int chips);
    int t = gen_sym[f] * sf + gen_cis[f] + chips;
    gen_sym[f]   = floor_div(t, sf);
    gen_cis[f]   = mod(t, sf);
    gen_epoch[f] = mod(gen_epoch[f] + chips, code_period);
    next_chip[f] += longint'(chips);
  endfunction

  // A fade (gap kind 3) silences the path while the fingers stay locked on the noise
  function automatic bit faded(int k);
    return gap_kind == 3 && k >= first_data + gap_symbol && k < first_data + gap_symbol + gap_length;
  endfunction

  function automatic void take_chip(int f);
    wiped_t w;
    longint n = next_chip[f];
    int k = int'(n / longint'(sf));
    real value_re = 0.0;
    real value_im = 0.0;
    real spread;
    bit noisy;
    int wipe_epoch = mod(gen_epoch[f] + (f == 1 ? side1 : 0), code_period);
    if (k < total_symbols && !faded(k)) begin
      real angle;
      angle = symbol_phase[k] + TWO_PI * real'(drift) / 4096.0 * real'(n) / real'(sf);
      spread = code[int'(n%longint'(code_period))] ? -1.0 : 1.0;
      value_re = real'(amplitude) * $cos(angle) * spread;
      value_im = real'(amplitude) * $sin(angle) * spread;
    end
    // Use noise1 on finger 1, with +noise1_in_word only from the move to the last word symbol
    noisy = f == 1 && (!noise1_in_word || (moved && k < first_data - 1));
    value_re += real'(noisy ? noise1 : noise) * gauss();
    value_im += real'(noisy ? noise1 : noise) * gauss();
    // A finger on a side lobe wipes the path with the code side1 chips away
    if (code[wipe_epoch]) begin
      value_re = -value_re;
      value_im = -value_im;
    end
    w.due_cycle = cycle + longint'(wipe_latency);
    w.valid = !stopped && !(f == int'(main_finger) && n >= search_gap_chip &&
        n < search_gap_chip + longint'(search_gap_length));
    w.re = int'(value_re);
    w.im = int'(value_im);
    w.cis = gen_cis[f];
    // A finger framed a code period off labels its symbols fold1 symbols away
    w.sym = gen_sym[f] + (f == 1 ? fold1 : 0);
    w.chip = n;
    wipe_queue[f].push_back(w);
    advance(f, 1);
  endfunction

  function automatic void apply_sym_phase(int delta, int offset);
    for (int f = 0; f < NUM_FINGERS; f++) begin
      int c = gen_cis[f] - delta;
      int w = 0;
      if (c < 0) w = -1;
      else if (c >= sf) w = 1;
      gen_cis[f] = mod(c, sf);
      gen_sym[f] = gen_sym[f] + offset + w;
    end
  endfunction

  // Burst side state
  int true_hyp;
  int hyp_offset;
  int boundary_error;
  bit first_boundary_seen;
  int hyp_k0;
  int last_uw_decision;
  longint uw_due;
  bit uw_sent;
  int hyp_checks = 0;
  int hyp_last_index[NUM_HYPS];
  int data_count = 0;
  int data_at_lock = -1;
  int erasures = 0;
  int mask_checks = 0;
  int assigned_checks = 0;
  int stale_words = 0;
  bit need_stale_words;
  int latency_checks = 0;
  longint last_diff_cycle = -10;
  bit ended = 1'b0;
  int join_first_whole = -1;
  bit joined = 1'b0;
  int gap_start_seen = -1;
  int gap_end_seen = -1;
  int alignment_error = 0;
  bit alignment_known = 1'b0;
  int alignment_first = 0;
  int alignment_worst = 0;
  int steps_seen = 0;
  int bank_moves = 0;
  bit bank_valid_last = 1'b0;
  bit need_bank_move;
  int slips = 0;
  int last_slip_symbol = -1;
  longint next_slip_chip = 0;
  int settle_checks = 0;
  int exact_checks = 0;
  bit slip_safe;
  bit timing_cmd_started = 1'b0;
  bit start_request = 1'b0;
  bit end_request = 1'b0;

  // Probe the finger events
  logic [NUM_FINGERS-1:0] event_valid;
  logic [NUM_FINGERS-1:0] event_d_ok;
  logic [NUM_FINGERS-1:0] event_t_ok;
  logic [SYM_INDEX_W-1:0] event_index[NUM_FINGERS];
  logic [2*CORDIC_W-1:0] event_error_probe[NUM_FINGERS];
  logic [2*CORDIC_W-2:0] event_energy_probe[NUM_FINGERS];
  logic [NUM_FINGERS-1:0] weight_take;
  logic [NUM_FINGERS-1:0] weight_settle;

  for (genvar f = 0; f < NUM_FINGERS; f++) begin : g_probe
    assign event_valid[f] = u_dut.g_finger[f].u_finger.o_event_valid;
    assign event_d_ok[f] = u_dut.g_finger[f].u_finger.o_event_d_ok;
    assign event_t_ok[f] = u_dut.g_finger[f].u_finger.o_event_t_ok;
    assign event_index[f] = u_dut.g_finger[f].u_finger.o_event_index;
    assign event_error_probe[f] = u_dut.g_finger[f].u_finger.o_event_error;
    assign event_energy_probe[f] = u_dut.g_finger[f].u_finger.o_event_energy;
    assign weight_take[f] = u_dut.u_deskew.u_weight.g_finger[f].take;
    assign weight_settle[f] = u_dut.u_deskew.u_weight.g_finger[f].valid_r[6];
  end

  // Judge the wholeness rules from the delivered flags
  localparam int RULE_MARGIN = 40;
  localparam int NOT_WHOLE = 0;
  localparam int WHOLE = 1;
  localparam int UNKNOWN = 2;
  longint align_cycle = -1;
  longint inactive_cycle[NUM_FINGERS];
  bit start_seen[NUM_FINGERS];
  bit running[NUM_FINGERS];
  int start_index[NUM_FINGERS];
  longint start_flag_cycle[NUM_FINGERS];
  bit mid_seen[NUM_FINGERS];
  int mid_index[NUM_FINGERS];
  longint mid_cycle[NUM_FINGERS];
  int symbol_state[NUM_FINGERS][int];
  int mid_state[NUM_FINGERS][int];
  int event_checks = 0;
  int timing_valid_events = 0;
  bit short_end[NUM_FINGERS][int];
  int short_first_spans = 0;
  bit need_short_first;

  // Leave a span unknown near the alignment or a change of activity
  function automatic bit span_known(int f, longint from_cycle);
    if (align_cycle < 0 || from_cycle < align_cycle + RULE_MARGIN) return 1'b0;
    if (inactive_cycle[f] >= from_cycle - 2 && inactive_cycle[f] <= from_cycle + 2) return 1'b0;
    return inactive_cycle[f] < cycle - 2;
  endfunction

  // Judge a symbol at the next start, and a mid-symbol span at its second mid chip. A
  // symbol starts at its flagged chip, or at a chip one symbol on from the running
  // symbol when a step skipped the flagged one.
  function automatic void note_flags(int f, int cis, int sym);
    bit start;
    start = cis == 0 || (running[f] && sym == start_index[f] + 1);
    if (start) begin
      // A step one chip later on chip 1 delivers the start chip twice. The
      // symbol before it ends at the first copy, so the latency counts from there.
      if (!(start_seen[f] && sym == start_index[f])) start_cycle[f][sym] = cycle;
      running[f] = 1'b1;
      if (start_seen[f]) begin
        if (!span_known(f, start_flag_cycle[f])) begin
          symbol_state[f][start_index[f]] = UNKNOWN;
        end else if (sym == start_index[f] + 1 && inactive_cycle[f] < start_flag_cycle[f]) begin
          symbol_state[f][start_index[f]] = WHOLE;
        end else begin
          symbol_state[f][start_index[f]] = NOT_WHOLE;
        end
      end

      // Mark a symbol whose start chip follows its mid chip in the next cycle
      if (mid_seen[f] && mid_index[f] == sym - 1 && mid_cycle[f] == cycle - 1) begin
        short_end[f][sym-1] = 1'b1;
      end
      start_seen[f] = 1'b1;
      start_index[f] = sym;
      start_flag_cycle[f] = cycle;
    end
    if (cis == sf / 2) begin
      if (!mid_seen[f] || !span_known(f, mid_cycle[f])) begin
        mid_state[f][sym] = UNKNOWN;
      end else if (sym == mid_index[f] + 1 && inactive_cycle[f] < mid_cycle[f]) begin
        mid_state[f][sym] = WHOLE;
      end else begin
        mid_state[f][sym] = NOT_WHOLE;
      end
      mid_seen[f]  = 1'b1;
      mid_index[f] = sym;
      mid_cycle[f] = cycle;
    end
  endfunction

  // Look up a state, a symbol without its flag chip being not whole
  function automatic int symbol_state_of(int f, int m);
    return symbol_state[f].exists(m) ? symbol_state[f][m] : NOT_WHOLE;
  endfunction

  function automatic int mid_state_of(int f, int m);
    return mid_state[f].exists(m) ? mid_state[f][m] : NOT_WHOLE;
  endfunction

  // Forget the flags at a burst start
  function automatic void forget_flags();
    for (int f = 0; f < NUM_FINGERS; f++) begin
      start_seen[f] = 1'b0;
      running[f]    = 1'b0;
      mid_seen[f]   = 1'b0;
      symbol_state[f].delete();
      mid_state[f].delete();
      short_end[f].delete();
      inactive_cycle[f] = cycle;
    end
    align_cycle = -1;
  endfunction

  function automatic int hyp_offset_of(int h);
    if (sf >= NUM_HYPS) return (h * sf) >> 4;
    return h;
  endfunction

  // The fine timing must place a boundary that lies inside the winner's
  // window to within fine_tolerance, and otherwise move it closer.
  function automatic void check_first_alignment();
    int hyps = (sf >= NUM_HYPS) ? NUM_HYPS : sf;
    int ahead_chips;
    int behind_chips;
    int where;
    int far;
    if (plain_search) begin
      check(
          alignment_first == -boundary_error, $sformatf(
          "alignment at lock %0d chips, expected the winner's %0d", alignment_first, -boundary_error
          ));
      return;
    end
    ahead_chips = true_hyp == 0 ? sf - hyp_offset_of(hyps - 1) :
        hyp_offset - hyp_offset_of(true_hyp - 1);
    behind_chips = true_hyp == hyps - 1 ? sf - hyp_offset :
        hyp_offset_of(true_hyp + 1) - hyp_offset;
    where = -boundary_error;
    if (fine_anywhere != 0 || (where >= -ahead_chips && where <= behind_chips)) begin
      check(alignment_first <= fine_tolerance && alignment_first >= -fine_tolerance, $sformatf(
            "alignment at lock %0d chips, boundary %0d chips from the winner's offset",
            alignment_first,
            where
            ));
    end else begin
      far = boundary_error < 0 ? -boundary_error : boundary_error;
      check(alignment_first < far && alignment_first > -far, $sformatf(
            "alignment at lock %0d chips, no closer than the winner's %0d",
            alignment_first,
            -boundary_error
            ));
    end
  endfunction

  task automatic pick_true_hyp();
    int best = sf;
    int hyps = (sf >= NUM_HYPS) ? NUM_HYPS : sf;
    for (int h = 0; h < hyps; h++) begin
      int d = mod(hyp_offset_of(h) - boundary + sf / 2, sf) - sf / 2;
      int a = d < 0 ? -d : d;
      if (a < best) begin
        best = a;
        true_hyp = h;
        boundary_error = d;
      end
    end

    // Name a neighbouring hypothesis instead, as the burst unit may on close correlations
    if (hyp_shift != 0) begin
      true_hyp = mod(true_hyp + hyp_shift, hyps);
      boundary_error = mod(hyp_offset_of(true_hyp) - boundary + sf / 2, sf) - sf / 2;
    end
    hyp_offset = hyp_offset_of(true_hyp);
  endtask

  // Expected bits of transmitted symbol k
  function automatic bit soft_matches(int k, logic signed [SOFT_W-1:0] s0,
                                      logic signed [SOFT_W-1:0] s1);
    if (s0 == 0) return 1'b0;
    if ((s0 < 0) != (bit0[k] == 1)) return 1'b0;
    if (dqpsk) begin
      if (s1 == 0) return 1'b0;
      if ((s1 < 0) != (bit1[k] == 1)) return 1'b0;
    end else if (s1 != 0) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Soft values from a phase and magnitude, as the decision rule defines them
  function automatic int wrap12(int value);
    int v = mod(value, 4096);
    return v >= 2048 ? v - 4096 : v;
  endfunction

  function automatic int soft_of(int c, int magnitude);
    int value = floor_div(c * magnitude, 1 << (10 + soft_shift));
    if (value > 31) return 31;
    if (value < -31) return -31;
    if (value == 0) return 1;
    return value;
  endfunction

  function automatic bit decision_consistent(int phase, int magnitude, int afc, int s0, int s1,
                                             int error);
    int phi = wrap12(phase - afc + (dqpsk ? 512 : 0));
    int c_re = 1024 - (phi < 0 ? -phi : phi);
    int q = wrap12(phi - 1024);
    int c_im = 1024 - (q < 0 ? -q : q);
    int d = wrap12(phase - afc);
    int want_error = dqpsk ? mod(d + 512, 1024) - 512 : mod(d + 1024, 2048) - 1024;
    if (dqpsk)
      return s0 == soft_of(
          c_im, magnitude
      ) && s1 == soft_of(
          c_re, magnitude
      ) && error == want_error;
    return s0 == soft_of(c_re, magnitude) && s1 == 0 && error == want_error;
  endfunction

  // Count the symbols that settle_updates updates take after a slip in data
  // symbol s. The one after s can still straddle the slip, so the count starts
  // one later, and the step lands during the symbol after the last update.
  function automatic int settle_after_updates(int s);
    int seen = 0;
    int d = s + 1;
    while (seen < settle_updates && first_data + d + 1 < total_symbols) begin
      int k;
      d++;
      k = first_data + d;
      if (dqpsk ? (bit0[k] != 0 || bit1[k] != 0) : bit0[k] != 0) seen++;
    end
    return d + 2 - s;
  endfunction

  // Erasure windows in data symbols
  function automatic int erasure_expectation(int m);
    int low;
    int high;
    if (gap_kind == 0 || gap_kind == 3 || gap_start_seen < 0) return 0;
    if (gap_kind == 1) begin
      low  = gap_symbol;
      high = gap_symbol + gap_length - 2;
    end else begin
      low  = gap_symbol;
      high = gap_symbol + gap_length;
    end
    if (m >= low && m <= high) return 1;
    if (m == low - 1 || m == high + 1 || m == high + 2) return 2;
    return 0;
  endfunction

  // Drive chips on the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (on[f]) begin
          period_phase[f] += 100;
          if (period_phase[f] >= period_x100) begin
            period_phase[f] -= period_x100;
            take_chip(f);
          end
        end
      end

      // Apply a command of cycle t after the step of cycle t + 1, as the generators do
      if (command_due) begin
        apply_sym_phase(command_delta, command_offset);
      end
      command_due = sym_phase.valid;
      command_delta = int'(sym_phase.delta);
      command_offset = int'(sym_phase.index_offset);
      if (sym_phase.valid) begin
        if (!locked) align_cycle = cycle;
        if (locked) begin
          steps_seen++;
          if (bank_valid_last) bank_moves++;
          if (verbose > 0) begin
            $display("tb_symbol: timing step %0d, alignment %0d", int'(sym_phase.delta),
                     alignment_error);
          end
        end
      end

      // The command register follows the bank's pulse by a cycle
      bank_valid_last = u_dut.bank_valid;

      for (int f = 0; f < NUM_FINGERS; f++) begin
        wiped[f].valid = 1'b0;
        delivered_valid[f] = 1'b0;
        if (wipe_queue[f].size() > 0 && wipe_queue[f][0].due_cycle <= cycle) begin
          wiped_t w;
          w = wipe_queue[f].pop_front();
          wiped[f].valid = w.valid;
          wiped[f].chip.re = SAMPLE_W'(w.re);
          wiped[f].chip.im = SAMPLE_W'(w.im);
          wiped[f].chip_in_sym = SF_W'(w.cis);
          wiped[f].sym_start = w.cis == 0;
          wiped[f].sym_mid = w.cis == sf / 2;
          wiped[f].sym_index = SYM_INDEX_W'(w.sym);
          delivered_chip[f] = w.chip;
          delivered_valid[f] = w.valid;
          if (w.valid) note_flags(f, w.cis, w.sym);
          if (f == int'(main_finger) && w.valid && timing_cmd_started && w.cis == hyp_offset &&
              !uw_sent && !moved) begin
            if (!first_boundary_seen) begin
              first_boundary_seen = 1'b1;
              hyp_k0 = int'((w.chip + longint'(sf / 2)) / longint'(sf));
              last_uw_decision = first_data - 1 - hyp_k0;
              $display("tb_symbol: hypothesis %0d (offset %0d) starts at chip %0d, symbol %0d",
                       true_hyp, hyp_offset, w.chip, hyp_k0);
            end
            boundary_cycle[boundaries] = cycle;
            boundaries++;
          end
        end
        status[f].active = on[f] && !stopped;
        status[f].locked = on[f] && !stopped && !unlocked;
        if (!status[f].active) begin
          inactive_cycle[f] = cycle;
          running[f] = 1'b0;
        end
      end
    end
  end

  // Follow the delivered chips
  always @(negedge clk) begin
    if (rst_n) begin
      int m;
      m = int'(main_finger);
      if (locked && delivered_valid[m]) begin
        int t_gen;
        int t_true;
        t_gen  = int'($signed(wiped[m].sym_index)) * sf + int'(wiped[m].chip_in_sym);
        t_true = int'(delivered_chip[m]) - first_data * sf;
        if (!alignment_known) begin
          alignment_first = t_gen - t_true;
          check_first_alignment();
          $display("tb_symbol: locked, generator %0d chips from the true symbol phase",
                   alignment_first);
        end
        alignment_known = 1'b1;
        alignment_error = t_gen - t_true;

        // Back on the true boundary from settle symbols after a slip
        if (settle >= 0 && slips > 0 && wiped[m].sym_start &&
            int'(wiped[m].sym_index) >= last_slip_symbol + settle) begin
          settle_checks++;
          check(alignment_error == 0, $sformatf(
                "data symbol %0d: alignment %0d chips, %0d symbols after the slip at %0d",
                int'(wiped[m].sym_index),
                alignment_error,
                int'(wiped[m].sym_index) - last_slip_symbol,
                last_slip_symbol
                ));
        end
        // On the true boundary from data symbol exact_from on
        if (exact_from >= 0 && wiped[m].sym_start && int'(wiped[m].sym_index) >= exact_from) begin
          exact_checks++;
          check(alignment_error == 0, $sformatf(
                "data symbol %0d: alignment %0d chips", int'(wiped[m].sym_index), alignment_error));
        end
        if (alignment_error > alignment_worst) alignment_worst = alignment_error;
        if (-alignment_error > alignment_worst) alignment_worst = -alignment_error;
      end
      if (joined && join_first_whole < 0 && delivered_valid[join_finger] &&
          wiped[join_finger].sym_start) begin
        join_first_whole = int'(wiped[join_finger].sym_index);
        $display("tb_symbol: finger %0d first whole symbol %0d", join_finger, join_first_whole);
      end
    end
  end

  // Record what the fine timing sees and decides, for dv/model/check_fine.py
  always @(negedge clk) begin
    if (rst_n && fine_dump && timing_cmd_started) begin
      if (u_dut.u_hyp.i_chip_valid && u_dut.u_hyp.searching_r && !u_dut.u_hyp.uw_mode_r) begin
        $fdisplay(fine_file, "chip %0d %0d %0d %0d %0d", cycle, int'(u_dut.u_hyp.i_chip_in_sym),
                  int'(u_dut.u_hyp.i_sym_index), int'(u_dut.u_hyp.i_chip.re),
                  int'(u_dut.u_hyp.i_chip.im));
      end
      if (hyp.valid) begin
        $fdisplay(fine_file, "turn %0d %0d %0d %0d %0d", cycle, int'(hyp.hyp), int'(hyp.sym_index),
                  int'(u_dut.hyp_turn), int'(afc_phase));
      end
      if (u_dut.u_hyp.u_fine.measure) begin
        $fdisplay(fine_file, "measure %0d %0d %0d", cycle, int'(u_dut.u_hyp.u_fine.turn_hyp_r),
                  int'(u_dut.u_hyp.u_fine.history_in));
      end
      // The select pulse itself races the bench's own drive, so use the first scan cycle
      if (u_dut.u_hyp.scan_r && u_dut.u_hyp.scan_hyp_r == 1) begin
        $fdisplay(fine_file, "select %0d %0d", cycle - 1, int'(u_dut.u_hyp.winner_r));
      end
      if (u_dut.u_hyp.estimate_valid) begin
        $fdisplay(fine_file, "estimate %0d %0d %0d", cycle, int'(u_dut.u_hyp.estimate_hyp_r),
                  int'(u_dut.u_hyp.estimate));
      end
      if (u_dut.u_hyp.o_command_valid) begin
        $fdisplay(fine_file, "command %0d %0d %0d", cycle, int'(u_dut.u_hyp.o_command_delta),
                  int'(u_dut.u_hyp.o_command_offset));
      end
    end
  end

  // Record what the boundary bank sees and sends, for dv/model/check_fine.py
  // Combining weight dump: resets, then the shifts, a new main finger, then
  // each power as the ratio it feeds is written
  int weight_powers[NUM_FINGERS][$];
  bit [NUM_FINGERS-1:0] weight_writing = '0;
  bit [NUM_FINGERS-1:0] weight_reset = '0;
  logic [NUM_FINGERS-1:0][3:0] weight_shift = '0;
  logic [NUM_FINGERS-1:0] weight_drop = '0;
  logic [FINGER_W-1:0] weight_main = '0;
  bit weight_recheck = 1'b0;

  always @(negedge clk) begin
    if (rst_n && weight_dump) begin
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (u_dut.u_deskew.u_weight.reset[f]) begin
          if (!weight_reset[f]) $fdisplay(weight_file, "reset %0d %0d", cycle, f);
          weight_writing[f] = 1'b0;
          weight_powers[f].delete();
        end else if (weight_reset[f]) begin
          $fdisplay(weight_file, "active %0d %0d", cycle, f);
          weight_recheck = 1'b1;
        end
        weight_reset[f] = u_dut.u_deskew.u_weight.reset[f];
      end

      // Write the shifts and drops when they change, and in the cycle after any input of the
      // rule has changed, so that an output that should have changed is checked as well
      if (weight_recheck || u_dut.u_deskew.u_weight.o_shift != weight_shift ||
          u_dut.u_deskew.u_weight.o_drop != weight_drop) begin
        weight_shift = u_dut.u_deskew.u_weight.o_shift;
        weight_drop  = u_dut.u_deskew.u_weight.o_drop;
        $fdisplay(weight_file, "shift %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                  int'(weight_shift[0]), int'(weight_shift[1]), int'(weight_shift[2]),
                  int'(weight_shift[3]), int'(weight_drop[0]), int'(weight_drop[1]),
                  int'(weight_drop[2]), int'(weight_drop[3]));
      end
      weight_recheck = 1'b0;
      if (u_dut.u_deskew.u_weight.i_main_finger != weight_main) begin
        weight_main = u_dut.u_deskew.u_weight.i_main_finger;
        $fdisplay(weight_file, "main %0d %0d", cycle, int'(weight_main));
        weight_recheck = 1'b1;
      end
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (weight_reset[f]) continue;
        if (weight_writing[f]) begin
          $fdisplay(weight_file, "take %0d %0d %0d", cycle, f, weight_powers[f].pop_front());
          $fdisplay(weight_file, "ratio %0d %0d %0d %0d %0d", cycle, f,
                    int'(u_dut.u_deskew.u_weight.ratio_r[f]),
                    int'(u_dut.u_deskew.u_weight.ready_r[f]),
                    int'(u_dut.u_deskew.u_weight.sinr_r[f]));
          weight_recheck = 1'b1;
        end
        weight_writing[f] = weight_settle[f];
        if (weight_take[f]) begin
          weight_powers[f].push_back(int'(u_dut.u_deskew.u_weight.i_event_power[f]));
        end
      end
    end
  end

  // Agreement check dump: every edge with a symbol, or a change of the main finger,
  // the resets or the drops, sampled ahead of the edge as the flops take them
  logic [FINGER_W-1:0] agree_main = '0;
  logic [NUM_FINGERS-1:0] agree_reset = '1;
  logic [NUM_FINGERS-1:0] agree_drop = '0;

  always @(posedge clk) begin
    string line;
    if (rst_n && weight_dump) begin
      if (u_dut.u_deskew.u_agree.i_valid || u_dut.u_deskew.u_agree.i_main_finger != agree_main ||
          u_dut.u_deskew.u_agree.reset != agree_reset ||
          u_dut.u_deskew.u_agree.o_drop != agree_drop) begin
        agree_main = u_dut.u_deskew.u_agree.i_main_finger;
        agree_reset = u_dut.u_deskew.u_agree.reset;
        agree_drop = u_dut.u_deskew.u_agree.o_drop;
        line = $sformatf(
            "agree %0d %0d %0d %0d %0d %0d %0d",
            cycle,
            int'(u_dut.u_deskew.u_agree.i_enable),
            int'(agree_main),
            int'(agree_reset),
            int'(u_dut.u_deskew.u_agree.i_valid),
            int'(u_dut.u_deskew.u_agree.i_written),
            int'(agree_drop)
        );
        for (int f = 0; f < NUM_FINGERS; f++) begin
          line = $sformatf(
              "%s %0d %0d",
              line,
              int'($signed(
                  u_dut.u_deskew.u_agree.i_re[f]
              )),
              int'($signed(
                  u_dut.u_deskew.u_agree.i_im[f]
              ))
          );
        end
        $fdisplay(weight_file, "%s", line);
      end
    end
  end

  int bank_last_cis[NUM_FINGERS] = '{default: -1};
  int bank_last_index[NUM_FINGERS] = '{default: 0};
  int bank_repeated_starts = 0;
  bit need_repeated_start;
  int bank_step_waits = 0;
  bit need_bank_step_wait;
  bit [NUM_FINGERS-1:0] bank_started = '0;
  bit [NUM_FINGERS-1:0] bank_waiting = '0;
  bit [NUM_FINGERS-1:0] bank_unlocked = '0;

  always @(negedge clk) begin
    if (rst_n && bank_dump) begin
      int reference;
      reference = int'(u_dut.u_bank.reference);
      if (u_dut.burst_start) $fdisplay(bank_file, "burst %0d", cycle);
      if (u_dut.u_bank.i_decide_valid) begin
        $fdisplay(bank_file, "decide %0d %0d %0d %0d", cycle, int'(u_dut.u_bank.i_decide_index),
                  int'(u_dut.u_bank.i_decide_phase), int'(u_dut.u_bank.i_afc_phase));
      end
      if (u_dut.burst_start) begin
        bank_started  = '0;
        bank_unlocked = '0;
      end
      // The bank waits from the cycle after uw_found, so dump its register
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (u_dut.u_bank.waiting[f] && !bank_waiting[f]) begin
          $fdisplay(bank_file, "uw %0d %0d %0d", cycle, f, int'(f == reference));
        end
      end
      bank_waiting = u_dut.u_bank.waiting;

      // Unlock of a finger the bank follows, before this cycle's chips
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if ((u_dut.u_bank.waiting[f] || u_dut.u_bank.armed[f]) && !u_dut.u_bank.i_locked[f] &&
            !bank_unlocked[f]) begin
          $fdisplay(bank_file, "unlock %0d %0d", cycle, f);
          bank_unlocked[f] = 1'b1;
        end
      end
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (!u_dut.u_bank.follow[f]) continue;
        if (u_dut.u_bank.waiting[f] || u_dut.u_bank.armed[f]) begin
          if (!bank_started[f] && bank_last_cis[f] >= 0) begin
            $fdisplay(bank_file, "before %0d %0d %0d", f, bank_last_cis[f], bank_last_index[f]);
          end
          bank_started[f] = 1'b1;
          $fdisplay(bank_file, "chip %0d %0d %0d %0d %0d %0d %0d", cycle, f,
                    int'(u_dut.u_bank.i_chip_in_sym[f]), int'(u_dut.u_bank.i_sym_index[f]),
                    int'(u_dut.u_bank.i_chip[f].re), int'(u_dut.u_bank.i_chip[f].im),
                    int'(u_dut.u_bank.i_afc_phase));
        end
        // Count start chips of the reference delivered twice while the bank sums
        if (f == reference && u_dut.u_bank.armed[f] && !u_dut.u_bank.done_r &&
            u_dut.u_bank.i_chip_in_sym[f] == '0 && bank_last_cis[f] == 0 &&
            int'(u_dut.u_bank.i_sym_index[f]) == bank_last_index[f]) begin
          bank_repeated_starts++;
        end
        bank_last_cis[f]   = int'(u_dut.u_bank.i_chip_in_sym[f]);
        bank_last_index[f] = int'(u_dut.u_bank.i_sym_index[f]);
      end
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (u_dut.u_bank.dir_valid[f]) begin
          $fdisplay(bank_file, "dir %0d %0d %0d %0d %0d %0d", cycle, f,
                    int'(u_dut.u_bank.dir_slot[f]), int'(u_dut.u_bank.dir_re[f]),
                    int'(u_dut.u_bank.dir_im[f]), int'(u_dut.u_bank.dir_scale[f]));
        end
      end
      if (u_dut.u_bank.i_step_valid) begin
        $fdisplay(bank_file, "step %0d %0d", cycle, int'(u_dut.step_later));
      end
      // Count the loop steps that come while the bank is ready to decide but for them
      if (u_dut.u_bank.i_step_valid && !u_dut.u_bank.busy && u_dut.u_bank.result_any_r &&
          !u_dut.u_bank.overrun_r && int'(u_dut.u_bank.quiet_r) == 64 &&
          ((u_dut.u_bank.done_r && !u_dut.u_bank.sent_r) ||
           (u_dut.u_bank.early_r && !u_dut.u_bank.early_sent_r && !u_dut.u_bank.done_r))) begin
        bank_step_waits++;
      end
      if (u_dut.u_bank.early_ready) begin
        $fdisplay(bank_file, "early %0d %0d", cycle,
                  int'(u_dut.u_bank.result_at_r) - int'(u_dut.u_bank.width_r));
      end
      if (u_dut.u_bank.frame_ready && !u_dut.u_bank.sent_r && !u_dut.u_bank.i_step_valid) begin
        $fdisplay(bank_file, "frame %0d %0d", cycle,
                  int'(u_dut.u_bank.result_at_r) - int'(u_dut.u_bank.width_r));
      end
      if (u_dut.u_bank.o_command_valid) begin
        $fdisplay(bank_file, "command %0d %0d", cycle, int'(u_dut.u_bank.o_command_delta));
      end
    end
  end

  // Count the buffer reads that meet a word of the wanted symbol in the buffer
  // of a finger not assigned in this burst, left there by an earlier burst
  always @(negedge clk) begin
    if (rst_n && timing_cmd_started && u_dut.u_hyp.fetch) begin
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (!on[f] && u_dut.u_hyp.buffer_tag[f] == u_dut.u_hyp.want_r) stale_words++;
      end
    end
  end

  // Give the main role to another finger inside the unique word
  always @(negedge clk) begin
    if (rst_n && move_to >= 0 && !moved && timing_cmd_started && !uw_sent &&
        delivered_valid[main_finger] &&
        delivered_chip[main_finger] >= longint'(move_symbol) * longint'(sf)) begin
      $display("tb_symbol: main role to finger %0d at cycle %0d, chip %0d of the burst", move_to,
               cycle, delivered_chip[main_finger]);
      moved = 1'b1;
      main_finger = FINGER_W'(move_to);
    end
  end

  // Join a finger and open gaps at chosen data symbols on the main generator
  always @(negedge clk) begin
    if (rst_n && locked) begin
      int m;
      m = int'(main_finger);
      if (join_finger >= 0 && !joined && gen_sym[m] >= join_symbol) begin
        joined = 1'b1;
        on[join_finger] = 1'b1;
        gen_cis[join_finger] = gen_cis[m];
        gen_sym[join_finger] = gen_sym[m];
        gen_epoch[join_finger] = gen_epoch[m];
        next_chip[join_finger] = next_chip[m];
        advance(join_finger, ahead[join_finger]);
        period_phase[join_finger] = period_phase[m];
        $display("tb_symbol: finger %0d assigned at data symbol %0d, %0d chips ahead", join_finger,
                 gen_sym[m], ahead[join_finger]);
      end

      // Move the symbol counters one chip on against the code and the data, where
      // no finger skips a start or middle chip
      slip_safe = 1'b1;
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (gen_cis[f] == 0 || gen_cis[f] == sf / 2) slip_safe = 1'b0;
      end
      if (slip_safe && ((slip_symbol >= 0 && slips == 0 && gen_sym[m] >= slip_symbol) ||
                        (slip_every > 0 && next_chip[m] >= next_slip_chip))) begin
        for (int f = 0; f < NUM_FINGERS; f++) begin
          int t;
          t = gen_sym[f] * sf + gen_cis[f] + 1;
          gen_sym[f] = floor_div(t, sf);
          gen_cis[f] = mod(t, sf);
        end
        slips++;
        last_slip_symbol = gen_sym[m];
        next_slip_chip   = next_chip[m] + longint'(slip_every);
        $display("tb_symbol: chip slip %0d at data symbol %0d", slips, gen_sym[m]);
        if (settle_updates > 0) begin
          settle = settle_after_updates(last_slip_symbol);
          $display("tb_symbol: %0d updates after the slip end at data symbol %0d", settle_updates,
                   last_slip_symbol + settle - 2);
        end
      end
      if (gap_kind != 0 && gap_start_seen < 0 && gen_sym[m] == gap_symbol && gen_cis[m] == 0) begin
        gap_start_seen = gap_symbol;
        if (gap_kind == 1) unlocked = 1'b1;
        else if (gap_kind == 2) stopped = 1'b1;
        $display("tb_symbol: gap opens at data symbol %0d", gap_symbol);
      end
      if (gap_start_seen >= 0 && gap_end_seen < 0 && gen_sym[m] == gap_symbol + gap_length &&
          gen_cis[m] == 0) begin
        gap_end_seen = gap_symbol + gap_length;
        unlocked = 1'b0;
        stopped = 1'b0;
        $display("tb_symbol: gap closes at data symbol %0d", gap_end_seen);
      end
    end
  end

  // Burst side: unique word on the true hypothesis
  always @(negedge clk) begin
    if (rst_n) begin
      timing_cmd.burst_start = start_request;
      timing_cmd.burst_end = end_request;
      timing_cmd.uw_found = 1'b0;
      start_request = 1'b0;
      end_request = 1'b0;
      if (hyp.valid) begin
        int h;
        int n;
        h = int'(hyp.hyp);
        n = int'(hyp.sym_index);
        check(!uw_sent || cycle <= uw_due + 4, "hypothesis decision after the unique word");
        if (hyp_last_index[h] >= 0) begin
          // A gap in the main finger's chips skips the boundaries inside it
          check(n == hyp_last_index[h] + 1 || (search_gap_length > 0 && n > hyp_last_index[h]),
                $sformatf("hypothesis %0d symbol %0d after %0d", h, n, hyp_last_index[h]));
        end
        hyp_last_index[h] = n;
        if (verbose > 1 || (verbose > 0 && h == true_hyp)) begin
          $display("tb_symbol: hyp %0d symbol %0d soft %0d %0d", h, n, int'(hyp.soft0),
                   int'(hyp.soft1));
        end
        if (h == true_hyp && first_boundary_seen) begin
          int k;
          k = hyp_k0 + n;
          // Decisions after a move can come from the old finger, later than this
          if (!moved && boundary_cycle.exists(n + 1)) begin
            latency_checks++;
            check(cycle - boundary_cycle[n+1] == longint'(HYP_LATENCY), $sformatf(
                  "hypothesis symbol %0d out %0d cycles after its boundary chip",
                  n,
                  cycle - boundary_cycle[n+1]
                  ));
          end
          if (k >= 2 && k < first_data) begin
            hyp_checks++;
            check_hyp_decision(soft_matches(k, hyp.soft0, hyp.soft1), $sformatf(
                               "hypothesis %0d symbol %0d (burst symbol %0d): soft %0d %0d, bits %0d %0d",
                               h,
                               n,
                               k,
                               int'(hyp.soft0),
                               int'(hyp.soft1),
                               bit0[k],
                               bit1[k]
                               ));
          end
          if (n == last_uw_decision && !uw_sent) begin
            uw_sent = 1'b1;
            uw_due  = cycle + longint'(period_x100 * (sf - 1) / 100) + longint'(4 + uw_extra);
          end
        end
      end
      if (uw_sent && cycle == uw_due) begin
        timing_cmd.uw_found = 1'b1;
        timing_cmd.hyp = HYP_W'(true_hyp);
        timing_cmd.data_start = SYM_INDEX_W'(last_uw_decision + 1);
        $display("tb_symbol: unique word found, hypothesis %0d, data start %0d", true_hyp,
                 last_uw_decision + 1);
      end
    end
  end

  // Nothing leaves after a burst end
  always @(posedge clk) begin
    if (timing_cmd.burst_end) ended <= 1'b1;
    else if (timing_cmd.burst_start) ended <= 1'b0;
  end

  // Data decisions
  always @(negedge clk) begin
    if (rst_n) begin
      if (ended) begin
        check(!data.valid && !diff.valid && !hyp.valid && !sym_phase.valid && !locked,
              "output after the burst end");
      end
      check(diff.valid == (data.valid && !data.erasure), "o_diff does not follow o_data");
      if (diff.valid) begin
        check(cycle - last_diff_cycle >= 2, "o_diff in consecutive cycles");
        last_diff_cycle = cycle;
      end
      if (locked && data_at_lock < 0) data_at_lock = data_count;
      if (data.valid && data_count < data_symbols) begin
        int m;
        int k;
        int expect_erasure;
        m = data_count;
        k = first_data + m;
        expect_erasure = erasure_expectation(m);
        check(int'(data.sym_index) == m, $sformatf(
              "data symbol %0d arrived as %0d", m, data.sym_index));
        if (data.erasure) begin
          erasures++;
          check(data.soft0 == 0 && data.soft1 == 0 && data.fingers == '0, $sformatf(
                "erasure %0d with soft %0d %0d fingers %b",
                m,
                int'(data.soft0),
                int'(data.soft1),
                data.fingers
                ));
          check(expect_erasure != 0, $sformatf("data symbol %0d erased", m));
        end else begin
          check(expect_erasure != 1, $sformatf("data symbol %0d not erased inside the gap", m));

          // Check that only the fingers assigned in this burst contribute
          begin
            logic [NUM_FINGERS-1:0] assigned;
            for (int f = 0; f < NUM_FINGERS; f++) assigned[f] = on[f];
            assigned_checks++;
            check((data.fingers & ~assigned) == '0, $sformatf(
                  "data symbol %0d from fingers %b, assigned %b", m, data.fingers, assigned));
          end
          check_decision(soft_matches(k, data.soft0, data.soft1), $sformatf(
                         "data symbol %0d: soft %0d %0d, bits %0d %0d, fingers %b, phase error %0d",
                         m,
                         int'(data.soft0),
                         int'(data.soft1),
                         bit0[k],
                         bit1[k],
                         data.fingers,
                         int'(data.phase_error)
                         ));
          // Allow a zero product on the noise of a fade
          if (!(gap_kind == 3 && m >= gap_symbol && m <= gap_symbol + gap_length)) begin
            check(data.mag != 0, $sformatf("data symbol %0d with zero magnitude", m));
          end
          check(data.mag == diff.mag && decision_consistent(
                int'(diff.phase),
                int'(diff.mag),
                int'(afc_phase),
                int'(data.soft0),
                int'(data.soft1),
                int'(data.phase_error)
                ), $sformatf(
                "data symbol %0d: soft %0d %0d, phase error %0d, mag %0d from phase %0d mag %0d",
                m,
                int'(data.soft0),
                int'(data.soft1),
                int'(data.phase_error),
                data.mag,
                int'(diff.phase),
                diff.mag
                ));
          if (data_at_lock >= 0 && m >= data_at_lock + 16 && expect_erasure == 0) begin
            logic [NUM_FINGERS-1:0] want;
            want = '0;
            for (int f = 0; f < burst_fingers; f++) begin
              if (f != join_finger) want[f] = 1'b1;
            end
            if (join_finger >= 0 && join_first_whole >= 0 && m >= join_first_whole + 1) begin
              want[join_finger] = 1'b1;
            end
            if (gap_kind == 0 || m < gap_symbol - 2 || m > gap_symbol + gap_length + 16) begin
              longint last_start;
              mask_checks++;
              check(data.fingers == want, $sformatf(
                    "data symbol %0d from fingers %b, expected %b", m, data.fingers, want));
              last_start = 0;
              for (int f = 0; f < NUM_FINGERS; f++) begin
                if (want[f] && start_cycle[f].exists(
                        m + 1
                    ) && start_cycle[f][m+1] > last_start) begin
                  last_start = start_cycle[f][m+1];
                end
              end
              latency_checks++;
              check(cycle - last_start == longint'(DATA_LATENCY), $sformatf(
                    "data symbol %0d out %0d cycles after the last finger started symbol %0d",
                    m,
                    cycle - last_start,
                    m + 1
                    ));
            end
          end
        end
        data_count++;
        if (data_count % 50 == 0) $display("tb_symbol: %0d data symbols", data_count);
      end else if (data.valid) begin
        data_count++;
      end
    end
  end

  // Keep every finger's timing products, and check each loop update against
  // the normalized error that the symbol unit guide defines
  longint event_error[NUM_FINGERS][int];
  longint event_energy[NUM_FINGERS][int];
  int tau_checks = 0;

  function automatic int floor_log2(longint value);
    int result = -1;
    while (value > 0) begin
      value = value >> 1;
      result++;
    end
    return result;
  endfunction

  function automatic longint clamp_long(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int expected_tau(longint error, longint energy);
    int f = floor_log2(longint'(sf));
    int level = floor_log2(energy);
    int shift = f + 7 - int'(cfg.stl_shift) - level;
    int bin;
    longint w;
    longint reciprocal;
    longint mantissa;
    if (shift >= 0) w = error <<< shift;
    else w = error >>> (-shift);
    w = clamp_long(w, 32767);
    if (level >= 5) bin = int'((energy >> (level - 5)) & 31);
    else bin = int'((energy << (5 - level)) & 31);
    reciprocal = (longint'(2) ** 22 / longint'(65 + 2 * bin) + 1) / 2;
    if (f <= 14) mantissa = longint'(sf) << (14 - f);
    else mantissa = longint'(sf) >> (f - 14);
    return int'(clamp_long(((w * reciprocal) >>> 15) * mantissa >>> 14, 16383));
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (event_valid[f] && event_t_ok[f]) begin
          event_error[f][int'(event_index[f])]  = longint'($signed(event_error_probe[f]));
          event_energy[f][int'(event_index[f])] = longint'(event_energy_probe[f]);
        end
      end
      if (u_dut.update_valid) begin
        int m;
        longint error_sum;
        longint energy_sum;
        m = int'(u_dut.update_index);
        error_sum = 0;
        energy_sum = 0;
        check(data.valid && int'(data.sym_index) == m, $sformatf(
              "timing update for symbol %0d without its decision", m));
        for (int f = 0; f < NUM_FINGERS; f++) begin
          if (data.fingers[f] && event_energy[f].exists(m)) begin
            error_sum += event_error[f][m];
            energy_sum += event_energy[f][m];
          end
        end
        tau_checks++;
        check(energy_sum > 0 && int'(u_dut.update_tau) == expected_tau(error_sum, energy_sum),
              $sformatf(
              "timing update for symbol %0d: tau %0d, expected %0d from e %0d, E %0d",
              m,
              int'(u_dut.update_tau),
              energy_sum > 0 ? expected_tau(
                  error_sum, energy_sum
              ) : 0,
              error_sum,
              energy_sum
              ));
      end
    end
  end

  // Check the products and timing products of every finger event
  always @(negedge clk) begin
    if (rst_n && timing_cmd_started && !ended && align_cycle >= 0) begin
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (event_valid[f]) begin
          int m;
          int earlier;
          int current;
          int span;
          bit want_d;
          bit want_t;
          m = int'($signed(event_index[f]));
          earlier = symbol_state_of(f, m - 1);
          current = symbol_state_of(f, m);
          span = mid_state_of(f, m);
          if (earlier != UNKNOWN && current != UNKNOWN && span != UNKNOWN) begin
            want_d = earlier == WHOLE && current == WHOLE;
            want_t = want_d && span == WHOLE;
            event_checks++;
            if (want_t) timing_valid_events++;

            // Count the first whole span of a finger that ends one cycle before a start chip
            if (want_t && short_end[f].exists(m) && mid_state_of(f, m - 1) != WHOLE) begin
              short_first_spans++;
            end
            check(event_d_ok[f] == want_d && event_t_ok[f] == want_t, $sformatf(
                  "finger %0d symbol %0d: product %0d timing %0d, expected %0d %0d",
                  f,
                  m,
                  event_d_ok[f],
                  event_t_ok[f],
                  want_d,
                  want_t
                  ));
          end
        end
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > longint'(max_cycles)) begin
      $display("TEST FAILED: watchdog after %0d cycles (%0d data symbols)", cycle, data_count);
      $fatal(1, "watchdog");
    end
  end

  // One burst from hand-off to burst end
  task automatic run_burst(int burst);
    make_burst();
    pick_true_hyp();
    burst_fingers = burst == 0 ? fingers : later_fingers;
    $display("tb_symbol: burst %0d, true hypothesis %0d at offset %0d, %0d chips from the boundary",
             burst, true_hyp, hyp_offset, boundary_error);
    $display("tb_symbol: burst %0d on %0d finger(s)", burst, burst_fingers);
    for (int h = 0; h < NUM_HYPS; h++) hyp_last_index[h] = -1;
    main_finger = FINGER_W'(main_index);
    moved = 1'b0;
    first_boundary_seen = 1'b0;
    boundary_cycle.delete();
    boundaries = 0;
    for (int f = 0; f < NUM_FINGERS; f++) begin
      start_cycle[f].delete();
      event_error[f].delete();
      event_energy[f].delete();
    end
    uw_sent = 1'b0;
    hyp_checks = 0;
    data_count = 0;
    data_at_lock = -1;
    erasures = 0;
    mask_checks = 0;
    assigned_checks = 0;
    stale_words = 0;
    join_first_whole = -1;
    joined = 1'b0;
    gap_start_seen = -1;
    gap_end_seen = -1;
    alignment_known = 1'b0;
    alignment_error = 0;
    alignment_worst = 0;
    steps_seen = 0;
    bank_moves = 0;
    bank_repeated_starts = 0;
    bank_step_waits = 0;
    slips = 0;
    last_slip_symbol = -1;
    settle_checks = 0;
    exact_checks = 0;
    next_slip_chip = longint'(first_data * sf + slip_every);

    // Hand-off: the main generator starts at chip 0 of symbol 0 on chip n0
    for (int f = 0; f < NUM_FINGERS; f++) begin
      on[f] = 1'b0;
      period_phase[f] = int'($urandom_range(period_x100 - 1));
      gen_cis[f] = 0;
      gen_sym[f] = 0;
      next_chip[f] = longint'(2 * sf + mod(sf - boundary, sf));
      gen_epoch[f] = int'(next_chip[f] % longint'(code_period));
    end
    for (int f = 0; f < burst_fingers; f++) begin
      if (f != join_finger) advance(f, ahead[f]);
    end

    forget_flags();
    start_request = 1'b1;
    timing_cmd_started = 1'b1;
    $display("tb_symbol: burst start");
    repeat (10) @(negedge clk);
    for (int f = 0; f < burst_fingers; f++) begin
      if (f != join_finger) on[f] = 1'b1;
    end

    wait (data_count >= data_symbols);
    repeat (20) @(negedge clk);
    end_request = 1'b1;
    timing_cmd_started = 1'b0;
    repeat (4) @(negedge clk);
    check(!locked, "o_locked still high after the burst end");
    for (int f = 0; f < NUM_FINGERS; f++) on[f] = 1'b0;
    repeat (wipe_latency + 40) @(negedge clk);

    $display("tb_symbol: %0d hypothesis decisions checked, %0d data symbols, %0d erasures",
             hyp_checks, data_count, erasures);
    $display("tb_symbol: locked at data symbol %0d, %0d finger masks and %0d latencies checked",
             data_at_lock, mask_checks, latency_checks);
    $display("tb_symbol: %0d data symbols checked against the assigned fingers", assigned_checks);
    $display("tb_symbol: %0d buffer reads met an earlier burst's word of the wanted symbol",
             stale_words);
    if (need_stale_words && burst == bursts - 1) begin
      check(stale_words > 0, "no earlier burst's word met in the last burst");
    end
    $display("tb_symbol: %0d timing steps after lock, alignment %0d chips at the end, %0d at worst",
             steps_seen, alignment_error, alignment_worst);
    $display("tb_symbol: %0d of the steps are moves of the boundary bank", bank_moves);
    if (need_bank_move) check(bank_moves > 0, "no move of the boundary bank");
    if (bank_dump) begin
      $display("tb_symbol: %0d start chips of the main finger repeated while the bank sums",
               bank_repeated_starts);
    end
    if (need_repeated_start) begin
      check(bank_repeated_starts > 0, "no start chip repeated while the bank sums");
    end
    if (bank_dump) begin
      $display("tb_symbol: %0d timing steps came while the bank was ready to decide",
               bank_step_waits);
    end
    if (need_bank_step_wait) begin
      check(bank_step_waits > 0, "no timing step came while the bank was ready to decide");
    end
    if (slip_symbol >= 0 || slip_every > 0) begin
      $display("tb_symbol: %0d chip slips, %0d alignments checked after them", slips,
               settle_checks);
      check(slips > 0, "no chip slip");
      if (settle >= 0) check(settle_checks > 0, "no alignment checked after a slip");
    end
    if (exact_from >= 0) begin
      $display("tb_symbol: %0d symbol starts checked on the true boundary from data symbol %0d",
               exact_checks, exact_from);
      check(exact_checks > 0, "no symbol start checked on the true boundary");
    end
    $display("tb_symbol: %0d finger events checked, %0d with valid timing products", event_checks,
             timing_valid_events);
    $display("tb_symbol: %0d first mid-symbol spans end one cycle before a start chip",
             short_first_spans);
    $display("tb_symbol: %0d timing updates checked", tau_checks);
    check(hyp_checks > 0, "no hypothesis decision checked");
    check(event_checks > 0, "no finger event checked");
    if (data_symbols >= 20) check(tau_checks > 0, "no timing update checked");
    if (need_short_first) begin
      check(short_first_spans > 0, "no first mid-symbol span ends right before a start chip");
    end
    check(uw_sent, "unique word never seen on the true hypothesis");
    if (move_to >= 0) check(moved, "main role never moved");
    check(alignment_known, "never locked");
    check(alignment_error <= tolerance && alignment_error >= -tolerance, $sformatf(
          "symbol phase %0d chips off at the end", alignment_error));
    if (bank_exact) begin
      check(alignment_error == 0, $sformatf(
            "boundary bank: symbol phase %0d chips off at the end", alignment_error));
    end
    if (expect_pull) begin
      check(steps_seen > 0, "no timing step");
    end else begin
      check(alignment_worst <= tolerance, $sformatf(
            "symbol phase wandered %0d chips", alignment_worst));
    end
    if (gap_kind == 1 || gap_kind == 2) check(erasures > 0, "no erasure in the gap");
    if (join_finger >= 0) check(join_first_whole >= 0, "joining finger never started");
  endtask

  initial begin
    int number;
    int stl_shift;
    int stl_limit;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sf=%d", sf)) sf = 16;
    if (!$value$plusargs("dqpsk=%d", number)) number = 0;
    dqpsk = number != 0;
    if (!$value$plusargs("period_x100=%d", period_x100)) period_x100 = 213;
    if (!$value$plusargs("fingers=%d", fingers)) fingers = 1;
    if (!$value$plusargs("later_fingers=%d", later_fingers)) later_fingers = fingers;
    if (!$value$plusargs("ahead0=%d", ahead[0])) ahead[0] = 0;
    if (!$value$plusargs("ahead1=%d", ahead[1])) ahead[1] = 0;
    if (!$value$plusargs("ahead2=%d", ahead[2])) ahead[2] = 0;
    if (!$value$plusargs("ahead3=%d", ahead[3])) ahead[3] = 0;
    if (!$value$plusargs("boundary=%d", boundary)) boundary = 0;
    if (!$value$plusargs("preamble=%d", preamble)) preamble = 6;
    if (!$value$plusargs("uw_len=%d", uw_len)) uw_len = 16;
    if (!$value$plusargs("data=%d", data_symbols)) data_symbols = 100;
    if (!$value$plusargs("amplitude=%d", amplitude)) amplitude = 300;
    if (!$value$plusargs("noise=%d", noise)) noise = 60;
    if (!$value$plusargs("noise1=%d", noise1)) noise1 = noise;
    if (!$value$plusargs("noise1_in_word=%d", number)) number = 0;
    noise1_in_word = number != 0;
    if (!$value$plusargs("side1=%d", side1)) side1 = 0;
    if (!$value$plusargs("fold1=%d", fold1)) fold1 = 0;
    if (!$value$plusargs("path_window=%d", path_window)) path_window = 32;
    if (!$value$plusargs("reacq_window=%d", reacq_window)) reacq_window = 32;
    if (!$value$plusargs("decision_errors=%d", decision_allowance)) decision_allowance = 0;
    if (!$value$plusargs("hyp_errors=%d", hyp_allowance)) hyp_allowance = 0;
    if (!$value$plusargs("code_period=%d", code_period)) code_period = 1023;
    if (!$value$plusargs("join=%d", join_finger)) join_finger = -1;
    if (!$value$plusargs("join_symbol=%d", join_symbol)) join_symbol = 30;
    if (!$value$plusargs("move_to=%d", move_to)) move_to = -1;
    if (!$value$plusargs("move_symbol=%d", move_symbol)) move_symbol = 0;
    if (!$value$plusargs("gap=%d", gap_kind)) gap_kind = 0;
    if (!$value$plusargs("gap_symbol=%d", gap_symbol)) gap_symbol = 40;
    if (!$value$plusargs("gap_length=%d", gap_length)) gap_length = 10;
    if (!$value$plusargs("search_gap_chip=%d", search_gap_chip)) search_gap_chip = 0;
    if (!$value$plusargs("search_gap_length=%d", search_gap_length)) search_gap_length = 0;
    if (!$value$plusargs("pull=%d", number)) number = 0;
    expect_pull = number != 0;
    if (!$value$plusargs("tolerance=%d", tolerance)) tolerance = 1;
    if (!$value$plusargs("drift=%d", drift)) drift = 0;
    if (!$value$plusargs("soft_shift=%d", soft_shift)) soft_shift = 4;
    if (!$value$plusargs("stl_shift=%d", stl_shift)) stl_shift = 5;
    if (!$value$plusargs("stl_limit=%d", stl_limit)) stl_limit = 1;
    if (!$value$plusargs("main=%d", main_index)) main_index = 0;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    if (!$value$plusargs("wipe_latency=%d", wipe_latency)) wipe_latency = 3;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 1;
    if (!$value$plusargs("uw_extra=%d", uw_extra)) uw_extra = 0;
    if (!$value$plusargs("hyp_shift=%d", hyp_shift)) hyp_shift = 0;
    if (!$value$plusargs("fine_tolerance=%d", fine_tolerance)) fine_tolerance = 0;
    if (!$value$plusargs("fine_anywhere=%d", fine_anywhere)) fine_anywhere = 0;
    if (!$value$plusargs("plain_search=%d", number)) number = 0;
    plain_search = number != 0;
    if (!$value$plusargs("fine_dump=%d", number)) number = 0;
    fine_dump = number != 0;
    if (!$value$plusargs("slip_every=%d", slip_every)) slip_every = 0;
    if (!$value$plusargs("slip_symbol=%d", slip_symbol)) slip_symbol = -1;
    if (!$value$plusargs("settle=%d", settle)) settle = -1;
    if (!$value$plusargs("settle_updates=%d", settle_updates)) settle_updates = 0;
    if (!$value$plusargs("exact_from=%d", exact_from)) exact_from = -1;
    if (!$value$plusargs("dir=%s", dir)) dir = "./";
    if (fine_dump) begin
      fine_file = $fopen({dir, "fine.txt"}, "w");
      if (fine_file == 0) $fatal(1, "tb_symbol: cannot write %sfine.txt", dir);
      $fdisplay(fine_file, "config %0d %0d %0d", sf, int'(dqpsk), drift);
    end
    if (!$value$plusargs("bank_dump=%d", number)) number = 0;
    bank_dump = number != 0;
    if (!$value$plusargs("weight_dump=%d", number)) number = 0;
    weight_dump = number != 0;
    if (weight_dump) begin
      weight_file = $fopen({dir, "weight.txt"}, "w");
      if (weight_file == 0) $fatal(1, "tb_symbol: cannot write %sweight.txt", dir);
    end
    if (!$value$plusargs("bank_exact=%d", number)) number = 0;
    bank_exact = number != 0;
    if (bank_dump) begin
      bank_file = $fopen({dir, "bank.txt"}, "w");
      if (bank_file == 0) $fatal(1, "tb_symbol: cannot write %sbank.txt", dir);
      $fdisplay(bank_file, "config %0d %0d %0d", sf, int'(dqpsk), data_symbols);
    end
    if (!$value$plusargs("short_first=%d", number)) number = 0;
    need_short_first = number != 0;
    if (!$value$plusargs("bank_move=%d", number)) number = 0;
    need_bank_move = number != 0;
    if (!$value$plusargs("repeated_start=%d", number)) number = 0;
    need_repeated_start = number != 0;
    if (!$value$plusargs("bank_step_wait=%d", number)) number = 0;
    need_bank_step_wait = number != 0;
    if (!$value$plusargs("stale_words=%d", number)) number = 0;
    need_stale_words = number != 0;
    if (2 + preamble + uw_len + data_symbols + 24 > MAX_SYMBOLS || code_period > MAX_PERIOD) begin
      $display("TEST FAILED: burst longer than %0d symbols or code period above %0d", MAX_SYMBOLS,
               MAX_PERIOD);
      $fatal(1, "scenario");
    end
    if (move_to >= fingers || move_to == main_index) begin
      $display("TEST FAILED: the main role must move to another of the fingers");
      $fatal(1, "scenario");
    end
    if (main_index >= fingers || main_index >= later_fingers || later_fingers > NUM_FINGERS ||
        ahead[main_index] != 0) begin
      $display("TEST FAILED: the main finger must be one of the fingers and have no offset");
      $fatal(1, "scenario");
    end
    max_cycles = (2 + preamble + uw_len + data_symbols + 40) * sf * period_x100 / 100 * 2 + 20000;
    max_cycles = max_cycles * bursts;

    $display("tb_symbol: seed %0d, SF %0d, %s, %0d.%02d cycles per chip, %0d finger(s)", seed, sf,
             dqpsk ? "DQPSK" : "DBPSK", period_x100 / 100, period_x100 % 100, fingers);
    $display("tb_symbol: true boundary at chip %0d of the generator symbol, %0d data symbols",
             boundary, data_symbols);

    cfg = '0;
    cfg.sf = SF_W'(sf);
    cfg.dqpsk = 1'(dqpsk);
    cfg.code_period = CODE_PHASE_W'(code_period);
    cfg.path_window = 6'(path_window);
    cfg.reacq_window = 6'(reacq_window);
    cfg.stl_shift = 4'(stl_shift);
    cfg.stl_limit = 6'(stl_limit);
    cfg.soft_shift = 4'(soft_shift);
    cfg.uw_len = 7'(uw_len);
    cfg.data_symbols = DATA_SYMBOLS_W'(data_symbols);
    main_finger = FINGER_W'(main_index);
    afc_phase = ANGLE_W'(drift);
    timing_cmd = '0;
    wiped = '0;
    status = '0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    for (int burst = 0; burst < bursts; burst++) begin
      run_burst(burst);
    end

    if (fine_dump) $fclose(fine_file);
    if (bank_dump) $fclose(bank_file);
    if (weight_dump) $fclose(weight_file);
    $display("tb_symbol: %0d hypothesis decision errors allowed, %0d seen", hyp_allowance,
             hyp_errors);
    $display("tb_symbol: %0d decision errors allowed, %0d seen", decision_allowance,
             decision_errors);
    $display("tb_symbol: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $fatal(1, "tb_symbol failed");
    end
  end

endmodule
