// Channel control testbench

module tb_dwell;
  import snf_pkg::*;

  localparam int GUARD_CYCLES = 4;
  localparam int SEARCH_CYCLES = 1;
  localparam int REACQ_EVENT_DELAY = 2;
  localparam int STORED_JUMP_CYCLES = 20;
  localparam int STROBE_LATENCY = 16;
  localparam int ARM_CREDIT = 12;
  localparam int ARM_MIN = 4;
  localparam int LEAD_SPAN = 24;
  localparam int EARLY_JUMP_DELAY = 12;
  localparam int VERIFY_JUMP_DELAY = 26;
  localparam int LATE_JUMP_DELAY = 27;
  localparam int RETRY_WAIT = 12;
  localparam int FRACTION_CYCLES = 13;
  localparam int FRACTION_CYCLES_SHORT = 10;
  localparam int ARITH_BASE_CYCLES = 9;
  localparam int WORD_CYCLES = 14;
  localparam int WORD_CYCLES_SHORT = 11;
  localparam int CARRIER_CYCLES = 34;
  localparam int CENTRE_SAMPLES = 18;
  localparam int SLACK_MARGIN = 4;
  localparam int BIAS_INDEX_CYCLES = 19;
  localparam int RRC_DELAY_SAMPLES = 16;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam longint INDEX_MASK = (64'd1 << INDEX_W) - 1;

  // Clock and reset
  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic                             rst_n;

  // DUT signals
  cfg_t                             cfg;
  ctrl_t                            ctrl;
  logic                             cfg_pending = 1'b0;
  logic           [    INDEX_W-1:0] index;
  acq_cmd_t                         acq_cmd;
  logic                             acq_cmd_valid;
  logic                             acq_cmd_ready;
  logic                             acq_abort;
  acq_result_t                      acq_result;
  gen_cmd_t                         gen_cmd;
  logic                             gen_cmd_valid;
  logic                             gen_cmd_ready;
  code_chip_t     [   NUM_GENS-1:0] code;
  finger_cmd_t                      finger_cmd;
  finger_status_t [NUM_FINGERS-1:0] finger_status;
  carrier_cmd_t                     carrier_cmd;
  burst_event_t                     burst_event;
  channel_state_e                   state;
  logic                             tracking;
  logic                             erase;
  logic                             stamp_hold;
  logic           [   FINGER_W-1:0] main_finger;
  dwell_event_t                     dwell_event;

  // Carrier word as the carrier unit keeps it, without its loops
  logic           [     FREQ_W-1:0] carrier_word;

  // Move the word by carrier_drift on every sample while the channel tracks, as a running FLL does
  int                               carrier_drift = 0;
  logic           [    INDEX_W-1:0] drift_index;

  // FLL pull-in still under way, as the bench sets it for each burst of the carrier check
  logic                             fll_running = 1'b0;

  always @(posedge clk) begin
    drift_index <= index;
    if (!rst_n || carrier_cmd.restore) carrier_word <= cfg.search_centre;
    else if (carrier_cmd.set_valid) carrier_word <= carrier_cmd.set_freq;
    else if (tracking && index != drift_index)
      carrier_word <= carrier_word + FREQ_W'(carrier_drift);
  end

  snf_dwell u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_ctrl         (ctrl),
      .i_cfg_pending  (cfg_pending),
      .i_index        (index),
      .o_acq_cmd      (acq_cmd),
      .o_acq_cmd_valid(acq_cmd_valid),
      .i_acq_cmd_ready(acq_cmd_ready),
      .o_acq_abort    (acq_abort),
      .i_acq_result   (acq_result),
      .o_gen_cmd      (gen_cmd),
      .o_gen_cmd_valid(gen_cmd_valid),
      .i_gen_cmd_ready(gen_cmd_ready),
      .i_code         (code),
      .i_sym_phase    (sym_phase_valid),
      .o_finger_cmd   (finger_cmd),
      .i_finger_status(finger_status),
      .o_carrier_cmd  (carrier_cmd),
      .i_freq         (carrier_word),
      .i_fll_running  (fll_running),
      .i_burst_event  (burst_event),
      .o_state        (state),
      .o_tracking     (tracking),
      .o_erase        (erase),
      .o_stamp_hold   (stamp_hold),
      .o_main_finger  (main_finger),
      .o_event        (dwell_event)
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
      if (errors <= 30) $display("[%0d] ERROR: %s", cyc, what);
    end
  endtask

  // Configuration functions
  function automatic cfg_t default_cfg();
    cfg_t c;
    c = '0;
    c.sf = SF_W'(16);
    c.code_period = CODE_PHASE_W'(1023);
    c.search_centre = 32'h0123_4567;
    c.dump_chips = SF_W'(64);
    c.acq_segments = 5'd16;
    c.acq_window = (OFFSET_W + 1)'(256);
    c.acq_levels = LEVEL_W'(1);
    for (int l = 0; l < NUM_LEVELS; l++) begin
      c.level[l].dwells = ACQ_DWELLS_W'(l + 2);
      c.level[l].thresh = THRESH_W'('h0800);
    end
    c.path_thresh = THRESH_W'('h0400);
    c.path_window = 6'd8;
    c.reacq_window = 6'd8;
    c.reacq_timeout = 16'd5;
    c.lock_max = 8'd16;
    c.uw_len = 7'd16;
    c.data_symbols = DATA_SYMBOLS_W'(64);
    return c;
  endfunction

  function automatic bit passes(input longint energy, input longint window, input longint thresh,
                                input longint noise);
    return energy * 16 * window >= ((thresh * noise) >> 8);
  endfunction

  function automatic longint span_of(input cfg_t c);
    return 64 * longint'(c.acq_segments);
  endfunction

  // Sample index
  int index_rate = 100;
  int index_every = 1;
  longint index_start = 0;
  always @(negedge clk) begin
    if (!rst_n) index <= INDEX_W'(index_start);
    else if (cyc % index_every == 0 && $urandom_range(99) < index_rate) index <= index + 1'b1;
  end

  // Generator jump latency of the configuration, as the code generator guide gives it
  function automatic int jump_latency();
    int bits;
    int work;
    if (cfg.stored_code) return STORED_JUMP_CYCLES;
    bits = 1;
    while (bits < CODE_PHASE_W && ((int'(cfg.code_period) - 1) >> bits) != 0) bits++;
    work = bits * ((int'(cfg.lfsr_degree) + 5) / 6);
    if (2 * int'(cfg.lfsr_degree) - 1 > work) work = 2 * int'(cfg.lfsr_degree) - 1;
    return work + 4;
  endfunction

  // Hand-off lead and arming need in samples, cycle budgets at the steady index rate
  function automatic longint arm_cycles();
    return (jump_latency() > ARM_CREDIT + ARM_MIN) ? jump_latency() - ARM_CREDIT : ARM_MIN;
  endfunction

  function automatic longint arm_min();
    longint pace = (index_every > 1) ? 64 / index_every + 1 : 64;
    return (arm_cycles() * pace + 63) / 64;
  endfunction

  function automatic longint handoff_lead();
    longint pace = (index_every > 1) ? 64 / index_every + 1 : 64;
    longint jump_lead = ((arm_cycles() + LEAD_SPAN) * pace) / 64;
    longint carrier_lead = (CARRIER_CYCLES * pace) / 64 +
        ((2 * longint'(cfg.dump_chips) < CENTRE_SAMPLES) ? CENTRE_SAMPLES - 2 * longint'(cfg.dump_chips) : 0);
    longint floor_lead = arm_min() + SLACK_MARGIN;
    if (floor_lead > carrier_lead) carrier_lead = floor_lead;
    return (jump_lead > carrier_lead) ? jump_lead : carrier_lead;
  endfunction

  // Acquisition engine model
  typedef struct {
    acq_result_t result;
    int          latency;
    longint      age;
    bit          on_paths;
    int          path_delay[NUM_PEAKS];  // half chips
    bit          path_valid[NUM_PEAKS];
    bit          exact;
  } plan_t;

  plan_t       plan_q             [$];
  plan_t       path_plan_q        [$];
  acq_cmd_t    acq_log            [$];
  acq_cmd_t    path_log           [$];
  longint      path_log_cycle     [$];
  longint      acq_log_cycle      [$];
  acq_result_t result_log         [$];
  longint      result_cycle       [$];
  int          acq_aborts = 0;
  int          acq_ready_pct = 50;
  longint      acq_log_gap        [$];
  longint      last_run_end = 0;
  localparam int ACQ_SHORT_START = 16;
  localparam int ACQ_LONG_START = 576;
  int          default_latency = 300;
  // Strongest cell of the last round of the stream, and a steady round put ahead of a plan whose
  // candidate would be refused as growing
  longint      growth_last = 0;
  bit          auto_steady = 1;
  int          steady_rounds = 0;
  plan_t       verify_plan_q            [$];

  // The engine runs one command and holds at most one more behind it
  bit          acq_busy = 0;
  bit          acq_stream = 0;
  int          acq_timer = 0;
  acq_cmd_t    acq_running;
  bit          acq_queued = 0;
  bit          acq_cut_now = 0;
  acq_cmd_t    acq_queue;
  int          acq_open_ready_pct = 5;
  bit          trace = 0;
  longint      acq_block_open_until = 0;
  int          acq_stale = 0;
  int          acq_timed = 0;
  int          acq_queued_count = 0;
  longint      acq_valid_since = -1;
  longint      last_search_cycle = -1;
  longint      last_verify_cycle = -1;
  longint      abort_due = -1;
  acq_result_t last_search_result;

  function automatic acq_result_t empty_result(input acq_run_e mode);
    acq_result_t r;
    r = '0;
    r.mode = mode;
    r.noise_sum = NOISE_W'(1_000_000);
    r.ref_phase = CODE_PHASE_W'($urandom_range(int'(cfg.code_period) - 1));
    return r;
  endfunction

  function automatic int next_latency(input acq_cmd_t c);
    if (c.mode == ACQ_RUN_PATH)
      return path_plan_q.size() > 0 ? path_plan_q[0].latency : default_latency;
    if (c.mode == ACQ_RUN_VERIFY)
      return verify_plan_q.size() > 0 ? verify_plan_q[0].latency : default_latency;
    return plan_q.size() > 0 ? plan_q[0].latency : default_latency;
  endfunction

  // Latest result whose peaks hold every location of a verify command
  function automatic int source_result(input acq_cmd_t c);
    for (int k = result_log.size() - 1; k >= 0; k--) begin
      bit same = (result_log[k].mode != ACQ_RUN_PATH);
      for (int i = 0; i < NUM_PEAKS; i++) begin
        if (c.verify_mask[i] && result_log[k].peak[i].location != c.verify_location[i]) same = 0;
      end
      if (same) return k;
    end
    return -1;
  endfunction

  // Burst end the next search must keep clear of
  bit     fence_due = 0;
  longint fence_end_index;
  int     fence_ends = 0;
  int     fence_checked = 0;

  function automatic longint fence_samples(input cfg_t c);
    return 2 * span_of(c) > 640 ? 2 * span_of(c) : 640;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !ctrl.enable) begin
      fence_due = 0;
    end else if (tracking && (burst_event.complete || burst_event.uw_miss ||
                              burst_event.truncated || burst_event.aborted)) begin
      fence_due = 1;
      fence_end_index = longint'(index);
      fence_ends++;
    end
  end

  // Start the first search after a burst end max(2M, 640) samples after the end event
  task automatic check_fence(input acq_cmd_t c);
    if (!fence_due) begin
      expect_true(!c.timed, "timed search run without a burst end before it");
      return;
    end
    fence_due = 0;
    fence_checked++;
    expect_true(c.timed, "first search after a burst end is not timed");
    expect_true(index_diff(longint'(c.start_index), fence_end_index) == fence_samples(cfg),
                $sformatf(
                "first search after a burst end starts %0d samples after it, expected %0d",
                index_diff(
                    longint'(c.start_index), fence_end_index
                ),
                fence_samples(
                    cfg
                )
                ));
    if (trace)
      $display(
          "[%0d] engine: fenced search from %0d starts at %0d",
          cyc,
          fence_end_index,
          longint'(c.start_index)
      );
  endtask

  // Check a command by the rule of the place it is taken into
  task automatic check_taken(input acq_cmd_t c);
    bit stale;
    longint since;
    since = acq_valid_q ? acq_valid_since : cyc;
    if (acq_busy && acq_running.mode == ACQ_RUN_SEARCH) stale = last_search_cycle >= since - 1;
    else stale = !c.timed && last_verify_cycle >= since - 1;
    if (c.mode == ACQ_RUN_VERIFY && stale) begin
      // A result came first, so the engine reads the locations against the wrong result
      acq_stale++;
      abort_due = cyc + 1;
      return;
    end
    if (acq_busy) begin
      acq_queued_count++;
      expect_true(c.mode == ACQ_RUN_VERIFY && !c.timed, "only verify runs may wait behind a run");
      for (int i = 0; i < NUM_PEAKS; i++) begin
        if (!c.verify_mask[i]) continue;
        if (acq_running.mode == ACQ_RUN_SEARCH) begin
          expect_true(c.verify_location[i] == last_search_result.peak[i].location, $sformatf(
                      "queued verify candidate %0d at %0d, the round had %0d",
                      i,
                      c.verify_location[i].offset,
                      last_search_result.peak[i].location.offset
                      ));
        end else begin
          expect_true(
              acq_running.verify_mask[i] && c.verify_location[i] == acq_running.verify_location[i],
              $sformatf("next level candidate %0d not as in the running level", i));
        end
      end
    end else if (c.mode == ACQ_RUN_VERIFY && c.timed) begin
      // A verify run that loads keeps every candidate on its offset
      int k = source_result(c);
      longint period = longint'(cfg.code_period);
      longint lag, span;
      acq_timed++;
      expect_true(k >= 0, "timed verify with locations of no result");
      if (k >= 0) begin
        lag = ((longint'(gen_phase[GEN_ACQ]) - longint'(result_log[k].ref_phase)) % period + period) % period;
        span = index_diff(longint'(c.start_index), longint'(result_log[k].dwell_start));
        expect_true(
            ((span - 2 * lag) % (2 * period) + 2 * period) % (2 * period) == 0, $sformatf(
            "timed verify starts %0d samples after its result, reference %0d chips on", span, lag));
      end
      expect_true(index_diff(longint'(c.start_index), longint'(index)) >= ACQ_LONG_START, $sformatf(
                  "timed verify starts %0d samples after it is taken",
                  index_diff(
                      longint'(c.start_index), longint'(index)
                  )
                  ));
      expect_true(slew_busy[GEN_ACQ] == 0, "verify presented before the slew finished");
    end else if (c.mode == ACQ_RUN_SEARCH) begin
      expect_true(c.stream, "search run stream flag");
      check_fence(c);
    end
  endtask

  // Hold a preamble run's result until its last sample has passed, as the engine does, when the
  // case needs the words the run was read with
  bit whole_at_samples = 0;

  function automatic bit whole_waits();
    if (!whole_at_samples || acq_running.mode != ACQ_RUN_PATH || !acq_running.whole) return 0;
    return index_diff(
        longint'(index), longint'(acq_running.start_index) + longint'(cfg.acq_window)
    ) < 0;
  endfunction

  task automatic start_run(input acq_cmd_t c);
    acq_busy    = 1;
    acq_running = c;
    acq_stream  = c.stream;
    acq_timer   = next_latency(c);
  endtask

  // Path runs aborted at the entry to REACQ
  int restarts = 0;
  channel_state_e engine_state_q = CH_IDLE;

  always @(posedge clk) begin
    engine_state_q <= rst_n ? state : CH_IDLE;
    if (!rst_n) begin
      acq_busy   = 0;
      acq_queued = 0;
    end else begin
      if (abort_due >= 0 && cyc >= abort_due) begin
        expect_true(acq_abort, "an overtaken verify command was not aborted once taken");
        abort_due = -1;
      end

      // A longer path run still open at the entry to REACQ is aborted with it
      if (state == CH_REACQ && engine_state_q != CH_REACQ && acq_busy && !acq_queued &&
          acq_running.mode == ACQ_RUN_PATH && !acq_running.whole &&
          int'(acq_running.dwells) != path_symbols(
              1
          ) && acq_timer > 2) begin
        expect_true(acq_abort, "path run left open at the entry to REACQ");
        restarts++;
      end
      if (acq_abort) begin
        if (trace) $display("[%0d] engine: abort", cyc);
        expect_true(acq_busy, "abort without a run in progress");
        acq_busy   = 0;
        acq_queued = 0;
        acq_aborts++;
      end else if (acq_busy && acq_timer > 0) begin
        acq_timer--;
      end
      if (acq_cmd_valid && acq_cmd_ready) begin
        if (acq_cmd.mode == ACQ_RUN_PATH) begin
          path_log.push_back(acq_cmd);
          path_log_cycle.push_back(cyc);
          check_path_aim();
        end else begin
          // Gap G from the end of the last run to the first dwell of this one
          acq_log.push_back(acq_cmd);
          acq_log_cycle.push_back(cyc);
          acq_log_gap.push_back(index_diff(longint'(index) + ACQ_SHORT_START, last_run_end));
          check_taken(acq_cmd);
          if (trace)
            $display(
                "[%0d] engine: takes %s stream %0d timed %0d mask %b busy %0d",
                cyc,
                acq_cmd.mode.name(),
                acq_cmd.stream,
                acq_cmd.timed,
                acq_cmd.verify_mask,
                acq_busy
            );
        end
        if (acq_cmd.mode == ACQ_RUN_SEARCH) growth_last = 0;
        if (!acq_busy) begin
          start_run(acq_cmd);
        end else begin
          acq_queued  = 1;
          acq_queue   = acq_cmd;
          // A verify behind a round takes over at a dwell boundary, maybe the round's own end
          acq_cut_now = acq_stream && $urandom_range(1);
        end
      end
      if (acq_busy && acq_queued && acq_cut_now) begin
        acq_queued  = 0;
        acq_cut_now = 0;
        start_run(acq_queue);
      end
    end
  end

  always @(negedge clk) begin
    acq_result.done <= 1'b0;
    // Hold ready until a command is taken, as the engine does while idle, and now and then
    // raise it behind an open run
    if (!rst_n || acq_abort) begin
      acq_cmd_ready <= 1'b0;
    end else if (!acq_busy) begin
      acq_cmd_ready <= acq_cmd_ready || $urandom_range(99) < acq_ready_pct;
    end else begin
      acq_cmd_ready <= !acq_queued && acq_timer > 2 && cyc >= acq_block_open_until &&
          (acq_cmd_ready || $urandom_range(99) < acq_open_ready_pct);
    end
    if (rst_n && acq_busy && acq_timer == 0 && !acq_abort && !whole_waits()) begin
      acq_result_t r;
      plan_t p;
      bit path, verify;
      path   = acq_running.mode == ACQ_RUN_PATH;
      verify = acq_running.mode == ACQ_RUN_VERIFY;
      if (path && path_plan_q.size() > 0) begin
        p = path_plan_q.pop_front();
        if (acq_running.whole && !p.exact) rescale_whole(p);
        if (!acq_running.whole && !p.exact && int'(acq_running.dwells) != path_symbols(0)) begin
          rescale_reacq(p);
        end
      end else if (verify && verify_plan_q.size() > 0) begin
        p = verify_plan_q.pop_front();
      end else if (!path && !verify && plan_q.size() > 0 && !acq_queued) begin
        // A round cut short by a queued verify reports nothing of the plan
        if (auto_steady && growth_refuses(plan_q[0].result)) begin
          p = steady_round(plan_q[0]);
          steady_rounds++;
        end else begin
          p = plan_q.pop_front();
        end
      end else begin
        p.result = empty_result(acq_running.mode);
        p.latency = default_latency;
        p.age = 0;
        p.on_paths = 0;
      end
      r = p.result;
      r.mode = acq_running.mode;
      // Report no capture for a candidate left out of the verify mask
      if (r.mode == ACQ_RUN_VERIFY) begin
        for (int i = 0; i < NUM_PEAKS; i++) begin
          if (!acq_running.verify_mask[i]) r.peak[i].valid = 1'b0;
        end
      end
      // Keep the centre cell for a preamble run only, as the engine does
      if (!(path && acq_running.whole)) begin
        r.centre = '0;
        r.strongest = '0;
      end else begin
        whole_result_cycle = cyc;
        whole_result_word  = longint'(carrier_word);
      end
      r.done = 1'b1;
      r.dwell_start = index - INDEX_W'(cfg.acq_window) - INDEX_W'(p.age);
      if (r.mode == ACQ_RUN_SEARCH) growth_last = r.peak[0].valid ? longint'(r.peak[0].energy) : 0;
      if (p.on_paths) place_paths(r, p);
      if (path && !acq_running.whole && check_open) check_result(r);
      acq_result <= r;
      if (trace)
        $display(
            "[%0d] engine: result %s, %0d peaks valid, queued %0d",
            cyc,
            r.mode.name(),
            $countones(
                {
                  r.peak[7].valid,
                  r.peak[6].valid,
                  r.peak[5].valid,
                  r.peak[4].valid,
                  r.peak[3].valid,
                  r.peak[2].valid,
                  r.peak[1].valid,
                  r.peak[0].valid
                }
            ),
            acq_queued
        );
      if (acq_queued) begin
        acq_queued = 0;
        start_run(acq_queue);
      end else if (acq_stream) begin
        acq_timer = default_latency;
      end else begin
        acq_busy = 0;
      end
    end
  end

  // Put each planned path at the offset where its chip lines up with the reference
  longint main_start = 0;
  longint main_phase = 0;

  function automatic longint index_diff(input longint a, input longint b);
    longint d = (a - b) & INDEX_MASK;
    return d >= (64'd1 << (INDEX_W - 1)) ? d - (64'd1 << INDEX_W) : d;
  endfunction

  // Check that a path run centres its first dwell on a symbol of the main path
  // The copy into the acquisition generator shows the source finger's next chip, and every chip
  // slewed after it moves the reference by two samples. The run must start on a symbol boundary,
  // after the slew, with the copied finger's chip of phase epoch + M - 1 on offset N/2 exactly.
  // The finger's timing is taken at the copy because a test may move it while the run waits.
  int path_aim_checks = 0;
  bit path_copy_seen = 0;
  longint path_arrival = 0;
  longint path_copy_count = 0;
  longint path_copy_phase = 0;
  longint path_copy_chip = 0;
  longint path_sym_moved = 0;
  bit path_jumped = 0;
  longint path_jump_phase = 0;
  int path_jumps = 0;
  int reacq_runs = 0;

  // Start of the first path run after a hand-off, checked against +first_start when given
  longint handoff_index = 0;
  bit first_path_due = 0;
  int first_start_bound = 0;
  longint first_start_worst = 0;

  function automatic void note_path_copy(input int source);
    path_copy_seen  = 1;
    path_arrival    = finger_next[source] + longint'(finger_bias[source]) + 2 * (span_of(cfg) - 1);
    path_copy_count = gen_count[source];
    path_copy_phase = longint'(gen_phase[source]);
    path_copy_chip  = longint'(gen_chip[source]) + longint'(gen_symbol[source]) * longint'(cfg.sf);
    path_sym_moved  = 0;
    path_jumped     = 0;
  endfunction

  function automatic longint modulo(input longint a, input longint m);
    return ((a % m) + m) % m;
  endfunction

  task automatic check_path_aim();
    longint centre, error, slewed, lead, twice, first;
    if (!path_copy_seen) begin
      expect_true(0, "path run without a copy into the acquisition generator");
      return;
    end
    path_copy_seen = 0;
    centre = longint'(acq_cmd.start_index) + longint'(cfg.acq_window) / 2;
    lead = index_diff(longint'(acq_cmd.start_index), longint'(index));
    if (path_jumped) begin
      // A jump shows no chip count, so take the chips moved from the start and check the phase
      // and the symbol boundary that they imply
      twice  = index_diff(centre, path_arrival);
      slewed = twice / 2;
      error  = twice - 2 * slewed;
      path_jumps++;
      expect_true(!jump_pending, "path run presented before the jump finished");
      expect_true(slewed < 0, $sformatf("jump for a path run %0d chips ahead", slewed));
      expect_true(
          modulo(path_copy_phase + slewed, longint'(cfg.code_period)) == path_jump_phase, $sformatf(
          "jump to phase %0d for %0d chips from phase %0d", path_jump_phase, slewed, path_copy_phase
          ));
      expect_true(modulo(path_copy_chip + slewed + path_sym_moved, longint'(cfg.sf)) == 0,
                  $sformatf(
                  "jump lands on chip %0d of a symbol of the main path",
                  modulo(
                      path_copy_chip + slewed + path_sym_moved, longint'(cfg.sf)
                  )
                  ));
    end else begin
      slewed = gen_count[GEN_ACQ] - path_copy_count;
      error  = index_diff(centre, path_arrival + 2 * slewed);
    end
    path_aim_checks++;
    $display(
        "[%0d] path run %0d%0s: window centre %0d samples from the main path, %0d chips %0s, start %0d samples ahead",
        cyc, path_aim_checks, acq_cmd.whole ? " (preamble)" : "", error, slewed,
        path_jumped ? "jumped" : "slewed", lead);
    if (acq_cmd.whole) begin
      check_preamble_run(slewed);
      if (first_path_due) begin
        first_path_due = 0;
        first = index_diff(longint'(acq_cmd.start_index) - 2 * (span_of(cfg) - 1), handoff_index);
        if (first > first_start_worst) first_start_worst = first;
        $display("[%0d] preamble run after the hand-off reads from %0d samples after it", cyc,
                 first);
        if (first_start_bound > 0)
          expect_true(first <= longint'(first_start_bound), $sformatf(
                      "preamble run reads from %0d samples after the hand-off, limit %0d",
                      first,
                      first_start_bound
                      ));
      end
      expect_true(error == 0, $sformatf(
                  "preamble window centred %0d samples from the main path", error));
      return;
    end
    if (first_path_due) begin
      first_path_due = 0;
      first = index_diff(longint'(acq_cmd.start_index), handoff_index);
      if (first > first_start_worst) first_start_worst = first;
      $display("[%0d] first path run after the hand-off starts %0d samples after it", cyc, first);
      if (first_start_bound > 0)
        expect_true(first <= longint'(first_start_bound), $sformatf(
                    "first path run starts %0d samples after the hand-off, limit %0d",
                    first,
                    first_start_bound
                    ));
    end
    expect_true(acq_cmd.timed, "path run without a start index");
    // Outside REACQ an open fade check asks for the shorter run, unless a result since it opened
    // held the main finger's own cell, whose pass may have closed it
    expect_true((acq_out_reacq && acq_out_check && int'(acq_cmd.dwells) == path_symbols(0
                )) || ((acq_in_reacq || acq_in_check) && int'(acq_cmd.dwells) == path_symbols(1)),
                $sformatf(
                "path run of %0d symbols at SF %0d, M %0d, expected %0d, or %0d in REACQ or a fade check",
                acq_cmd.dwells,
                cfg.sf,
                span_of(
                    cfg
                ),
                path_symbols(
                    0
                ),
                path_symbols(
                    1
                )
                ));
    if (acq_in_reacq) reacq_runs++;
    expect_true(error == 0, $sformatf("path window centred %0d samples from the main path", error));
    expect_true(gen_chip[GEN_ACQ] == 0, $sformatf(
                "path reference starts at chip %0d of a symbol", gen_chip[GEN_ACQ]));
    expect_true(slew_busy[GEN_ACQ] == 0, "path run presented before the slew finished");
    expect_true(slewed > -2 * span_of(cfg) && slewed < longint'(cfg.sf) + 2 * ACQ_LONG_START,
                $sformatf("%0d chips slewed at SF %0d", slewed, cfg.sf));
    expect_true(
        lead >= ACQ_LONG_START && lead < 4 * ACQ_LONG_START + 4 * longint'(cfg.sf) + 4 * span_of(cfg
        ), $sformatf("path run starts %0d samples after it is taken", lead));
  endtask

  // Check the preamble run that follows a hand-off
  // It reads one dwell of the whole reference from finger 0's first chip on, so its offset N/2
  // lies N/4 chips or more past that chip and every offset sees only samples after the hand-off.
  int preamble_runs = 0;
  bit preamble_exact = 0;
  task automatic check_preamble_run(input longint slewed);
    preamble_runs++;
    middle_word = -1;
    middle_index = longint'(acq_cmd.start_index) + longint'(cfg.acq_window) / 2 - span_of(cfg) + 1;
    preamble_exact = slewed == longint'(cfg.acq_window) / 4;
    expect_true(first_path_due, "preamble run other than the first path run after a hand-off");
    expect_true(longint'(cfg.code_period) >= longint'(span_of(cfg)) - 1, $sformatf(
                "preamble run at P = %0d with M = %0d", cfg.code_period, span_of(cfg)));
    expect_true(!path_jumped, "preamble run placed with a jump");
    expect_true(acq_cmd.timed, "preamble run without a start index");
    expect_true(int'(acq_cmd.dwells) == 1, $sformatf("preamble run of %0d dwells", acq_cmd.dwells));
    expect_true(
        slewed >= longint'(cfg.acq_window) / 4 && slewed < longint'(cfg.acq_window) / 4 + 1024,
        $sformatf("preamble reference %0d chips past finger 0's first chip", slewed));
    expect_true(slew_busy[GEN_ACQ] == 0, "preamble run presented before the slew finished");
    expect_true(index_diff(longint'(acq_cmd.start_index), longint'(index)) >= ACQ_LONG_START,
                "preamble run starts inside the long start");
  endtask

  // Move the planned peaks of a path run onto the threshold of one symbol for a preamble run
  function automatic void rescale_whole(inout plan_t p);
    longint noise = longint'(p.result.noise_sum);
    for (int i = 0; i < NUM_PEAKS; i++) begin
      if (p.path_valid[i] && p.result.peak[i].valid) begin
        bit pass = int'(p.result.peak[i].energy) >= edge_energy(
            path_thresh_of(run_symbols()), noise, 1, 0
        );
        p.result.peak[i].energy =
            ACQ_CELL_W'(edge_energy(longint'(cfg.path_thresh), noise, pass, 0));
      end
    end
  endfunction

  // Move the planned peaks of a path run onto the threshold of the shorter REACQ run, each by its
  // own margin and on its own side
  function automatic void rescale_reacq(inout plan_t p);
    longint noise = longint'(p.result.noise_sum);
    int old_pass, old_fail, margin;
    old_pass = edge_energy(path_thresh_of(run_symbols(0)), noise, 1, 0);
    old_fail = edge_energy(path_thresh_of(run_symbols(0)), noise, 0, 0);
    for (int i = 0; i < NUM_PEAKS; i++) begin
      if (p.path_valid[i] && p.result.peak[i].valid) begin
        bit pass = int'(p.result.peak[i].energy) >= old_pass;
        margin = pass ? int'(p.result.peak[i].energy) - old_pass :
            old_fail - int'(p.result.peak[i].energy);
        p.result.peak[i].energy =
            ACQ_CELL_W'(edge_energy(path_thresh_of(run_symbols(1)), noise, pass, margin));
      end
    end
  endfunction

  function automatic void place_paths(inout acq_result_t r, input plan_t p);
    longint centre, x, period;
    period = longint'(cfg.code_period);
    centre = (longint'(cfg.acq_window) / 4) * 2;
    if ((index_diff(longint'(r.dwell_start) + centre, main_start) & 1) != 0) begin
      r.dwell_start = r.dwell_start - 1'b1;
    end
    x = main_phase + index_diff(longint'(r.dwell_start) + centre, main_start) / 2;
    x = ((x % period) + period) % period;
    r.ref_phase = CODE_PHASE_W'((x - (span_of(cfg) - 1) % period + period) % period);
    for (int i = 0; i < NUM_PEAKS; i++) begin
      if (p.path_valid[i]) begin
        r.peak[i].location.offset = OFFSET_W'(centre + p.path_delay[i]);
        r.peak[i].location.bin = '0;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && acq_result.done) begin
      result_log.push_back(acq_result);
      result_cycle.push_back(cyc);
      if (acq_result.mode == ACQ_RUN_SEARCH) last_search_cycle = cyc;
      if (acq_result.mode == ACQ_RUN_VERIFY) last_verify_cycle = cyc;
      if (acq_result.mode == ACQ_RUN_SEARCH) last_search_result = acq_result;
      if (acq_result.mode != ACQ_RUN_PATH) begin
        last_run_end = (longint'(acq_result.dwell_start) + longint'(cfg.acq_window)) & INDEX_MASK;
      end
    end
  end

  // Code generator model
  gen_cmd_t gen_log                  [       $];
  longint   gen_log_cycle            [       $];
  int       gen_busy = 0;
  int       gen_ready_pct = 40;
  bit       jump_pending = 0;
  gen_cmd_t jump_cmd;
  longint   jump_end_cycle = 0;
  int       gen_phase                [NUM_GENS];
  int       gen_chip                 [NUM_GENS];
  int       gen_symbol               [NUM_GENS];
  longint   gen_count                [NUM_GENS];
  int       slew_busy                [NUM_GENS];

  // Give symbol phase commands to every generator at random
  // A command given in cycle t moves the generators from cycle t + 2, as in the code unit. Hold a
  // command back while a path run waits for ready, because it would move GEN_ACQ before the
  // engine takes the run. At +sym_phase_late=1 every other path run gets a command in the cycle
  // before channel control presents it.
  int       sym_phase_rate = 0;
  int       sym_phase_count = 0;
  int       sym_phase_hits = 0;
  bit       sym_phase_late = 0;
  int       sym_phase_late_count = 0;
  int       sym_phase_late_seen = 0;
  bit       sym_phase_random = 0;
  bit       sym_phase_directed = 0;
  logic     sym_phase_valid;
  int       sym_phase_delta = 0;
  bit       sym_phase_due = 0;
  int       sym_phase_due_delta = 0;

  assign sym_phase_valid = (sym_phase_random && !(acq_cmd_valid && acq_cmd.mode == ACQ_RUN_PATH)) ||
      sym_phase_directed;

  // Find the cycle before a run is presented
  always @(negedge clk) begin
    sym_phase_directed = 0;
    if (rst_n && sym_phase_late && u_dut.u_path.step_r.name() == "STEP_SLEWING" &&
        u_dut.u_path.settle_r == '0 && u_dut.path_enable) begin
      sym_phase_late_seen++;
      sym_phase_directed = sym_phase_late_seen % 2 == 1;
    end
  end

  task automatic draw_sym_phase();
    int delta;
    if ($urandom_range(3) == 0) delta = $urandom_range(2 * int'(cfg.sf) - 2) - int'(cfg.sf) + 1;
    else delta = $urandom_range(1) ? 1 : -1;
    sym_phase_random <= delta != 0;
    sym_phase_delta  <= delta;
  endtask

  task automatic apply_sym_phase(int delta);
    int moved, wrap;
    sym_phase_count++;
    if (path_copy_seen) begin
      sym_phase_hits++;
      path_sym_moved = path_sym_moved - longint'(delta);
    end
    for (int g = 0; g < NUM_GENS; g++) begin
      moved = gen_chip[g] - delta;
      wrap = moved < 0 ? -1 : (moved >= int'(cfg.sf) ? 1 : 0);
      gen_chip[g] = moved - wrap * int'(cfg.sf);
      gen_symbol[g] = gen_symbol[g] + wrap;
    end
  endtask

  // A stall holds ready low for a while once a jump is presented
  int jump_stall = 0;
  always @(negedge clk) begin
    if (jump_stall > 0 && gen_cmd_valid && gen_cmd.op == GEN_JUMP) jump_stall--;
    gen_cmd_ready <= rst_n && gen_busy == 0 && !(jump_stall > 0 && gen_cmd.op == GEN_JUMP) &&
        ($urandom_range(
        99
    ) < gen_ready_pct);
  end

  always @(posedge clk) begin
    int busy;
    if (!rst_n) begin
      gen_busy     <= 0;
      jump_pending <= 0;
      for (int g = 0; g < NUM_GENS; g++) begin
        gen_phase[g]  = 0;
        gen_chip[g]   = 0;
        gen_symbol[g] = 0;
        gen_count[g]  = 0;
        slew_busy[g]  = 0;
      end
    end else begin
      for (int g = 0; g < NUM_GENS; g++) if (slew_busy[g] > 0) slew_busy[g]--;
      if (gen_busy > 0) begin
        gen_busy <= gen_busy - 1;
        if (gen_busy == 1 && jump_pending) begin
          jump_pending <= 0;
          gen_phase[jump_cmd.gen]  = int'(jump_cmd.phase);
          gen_chip[jump_cmd.gen]   = 0;
          gen_symbol[jump_cmd.gen] = 0;
          gen_count[jump_cmd.gen]  = 0;
        end
      end
      if (gen_cmd_valid && gen_cmd_ready) begin
        gen_log.push_back(gen_cmd);
        gen_log_cycle.push_back(cyc);
        unique case (gen_cmd.op)
          GEN_JUMP: begin
            if (gen_cmd.gen == GEN_W'(GEN_ACQ)) begin
              expect_true(path_copy_seen,
                          "jump of the acquisition generator outside a path search");
              path_jumped = 1;
              path_jump_phase = longint'(gen_cmd.phase);
            end
            jump_pending <= 1;
            jump_cmd     <= gen_cmd;
            busy = $urandom_range(jump_latency(), 1);
            gen_busy <= busy;
            jump_end_cycle = cyc + longint'(busy);
          end
          GEN_RESET: begin
            gen_phase[gen_cmd.gen]  = 0;
            gen_chip[gen_cmd.gen]   = 0;
            gen_symbol[gen_cmd.gen] = 0;
            gen_count[gen_cmd.gen]  = 0;
          end
          GEN_COPY: begin
            if (gen_cmd.gen == GEN_W'(GEN_ACQ)) note_path_copy(int'(gen_cmd.source));
            gen_phase[gen_cmd.gen]  = gen_phase[gen_cmd.source];
            gen_chip[gen_cmd.gen]   = gen_chip[gen_cmd.source];
            gen_symbol[gen_cmd.gen] = gen_symbol[gen_cmd.source];
            gen_count[gen_cmd.gen]  = gen_count[gen_cmd.source];
          end
          GEN_SLEW: begin
            longint chips;
            chips = longint'($signed(gen_cmd.slew));
            expect_true(chips > 0, "non-positive slew of an idle generator");
            gen_count[gen_cmd.gen] = gen_count[gen_cmd.gen] + chips;
            gen_phase[gen_cmd.gen] = int'((longint'(gen_phase[gen_cmd.gen]) + chips) % longint'(cfg.code_period));
            chips = longint'(gen_chip[gen_cmd.gen]) + longint'(gen_symbol[gen_cmd.gen]) * longint'(cfg.sf) + chips;
            gen_chip[gen_cmd.gen] = int'(chips % longint'(cfg.sf));
            gen_symbol[gen_cmd.gen] = int'(chips / longint'(cfg.sf));
            slew_busy[gen_cmd.gen] = int'((longint'($signed(gen_cmd.slew)) + 1) / 2);
          end
          default: begin
            expect_true(0, "unexpected generator command");
          end
        endcase
      end
      // Apply the command of the cycle before, then take this cycle's
      if (sym_phase_due) apply_sym_phase(sym_phase_due_delta);
      sym_phase_due = sym_phase_valid;
      sym_phase_due_delta = sym_phase_directed ? 1 : sym_phase_delta;
      if (sym_phase_directed) sym_phase_late_count++;
      sym_phase_random <= 1'b0;
      if (sym_phase_rate > 0 && $urandom_range(999) < sym_phase_rate) draw_sym_phase();
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GENS; g++) begin
      code[g] = '0;
      code[g].epoch = CODE_PHASE_W'(gen_phase[g]);
      code[g].chip_in_sym = SF_W'(gen_chip[g]);
      code[g].sym_index = SYM_INDEX_W'(gen_symbol[g]);
      code[g].sym_start = (gen_chip[g] == 0);
    end
  end

  // Handshake stability
  gen_cmd_t gen_cmd_q;
  bit       gen_wait_q = 0;
  acq_cmd_t acq_cmd_q;
  bit       acq_wait_q = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (gen_wait_q)
        expect_true(gen_cmd_valid && gen_cmd == gen_cmd_q,
                    "generator command changed before ready");
      if (acq_wait_q)
        expect_true(acq_cmd_valid && acq_cmd == acq_cmd_q,
                    "acquisition command changed before ready");
      gen_wait_q <= gen_cmd_valid && !gen_cmd_ready;
      gen_cmd_q  <= gen_cmd;
      acq_wait_q <= acq_cmd_valid && !acq_cmd_ready;
      acq_cmd_q  <= acq_cmd;
    end else begin
      gen_wait_q <= 0;
      acq_wait_q <= 0;
    end
  end

  // Finger model
  bit     finger_active   [NUM_FINGERS];
  bit     finger_lock_req [NUM_FINGERS];
  int     finger_bias     [NUM_FINGERS];
  int     finger_strength [NUM_FINGERS];
  longint first_chip_index[NUM_FINGERS];
  longint first_chip_count[NUM_FINGERS];
  int     first_chip_phase[NUM_FINGERS];
  longint finger_next     [NUM_FINGERS];
  longint finger_first    [NUM_FINGERS];
  int     finger_freq     [NUM_FINGERS];

  typedef struct {
    longint      cycle;
    longint      index;
    finger_cmd_t cmd;
  } finger_log_t;
  finger_log_t finger_log[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FINGERS; f++) finger_active[f] = 0;
    end else if (finger_cmd.assign_valid || finger_cmd.release_valid) begin
      finger_log_t entry;
      entry.cycle = cyc;
      entry.index = longint'(index);
      entry.cmd   = finger_cmd;
      finger_log.push_back(entry);
      expect_true(!(finger_cmd.assign_valid && finger_cmd.release_valid),
                  "assign and release together");
      if (finger_cmd.assign_valid) begin
        finger_active[finger_cmd.finger] = 1;
        finger_next[finger_cmd.finger]   = longint'(finger_cmd.start_index);
        finger_first[finger_cmd.finger]  = -1;
        expect_true(
            ((longint'(finger_cmd.start_index) - longint'(index)) & INDEX_MASK) >= arm_min() &&
                    ((longint'(finger_cmd.start_index) - longint'(index)) & INDEX_MASK) < (64'd1 << 40),
            $sformatf(
            "start index %0d less than %0d samples ahead of %0d",
            finger_cmd.start_index,
            arm_min(),
            index
            ));
      end else begin
        finger_active[finger_cmd.finger] = 0;
      end
    end
  end

  // Any active finger locked, which holds the REACQ symbol count
  function automatic bit any_finger_locked();
    bit any = 0;
    foreach (finger_status[f]) any |= finger_status[f].active && finger_status[f].locked;
    return any;
  endfunction

  logic [INDEX_W-1:0] index_seen;
  always @(negedge clk) begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      finger_status[f] <= '0;
      finger_status[f].active <= rst_n && finger_active[f];
      finger_status[f].locked <= rst_n && finger_active[f] && finger_lock_req[f];
      finger_status[f].lock_count <= 8'(finger_strength[f]);
      finger_status[f].nco_freq <= FREQ_W'(32'h8000_0000 + finger_freq[f]);
    end
    if (rst_n) begin
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (finger_active[f] && ((longint'(index) - finger_next[f]) & INDEX_MASK) < (64'd1 << 40) &&
            index != index_seen) begin
          // The interpolator strobes the chip of a sample 16 cycles later at the earliest
          expect_true(
              !(jump_pending && jump_cmd.gen == GEN_W'(f) &&
                        cyc + STROBE_LATENCY <= jump_end_cycle),
              $sformatf("finger %0d strobes during a jump of its generator", f));
          expect_true(slew_busy[f] == 0, $sformatf(
                      "finger %0d strobes during a slew of its generator", f));
          if (finger_first[f] < 0) begin
            finger_first[f] = cyc;
            first_chip_index[f] = finger_next[f];
            first_chip_count[f] = gen_count[f];
            first_chip_phase[f] = gen_phase[f];
          end
          finger_status[f].chip_valid  <= 1'b1;
          finger_status[f].chip_index  <= INDEX_W'(finger_next[f] + longint'(finger_bias[f]));
          finger_status[f].code_phase  <= CODE_PHASE_W'(gen_phase[f]);
          finger_status[f].sym_start   <= (gen_chip[f] == 0);
          finger_status[f].chip_in_sym <= SF_W'(gen_chip[f]);
          finger_status[f].sym_index   <= SYM_INDEX_W'(gen_symbol[f]);
          gen_phase[f] = (gen_phase[f] + 1) % int'(cfg.code_period);
          gen_count[f] = gen_count[f] + 1;
          gen_chip[f]  = gen_chip[f] + 1;
          if (gen_chip[f] == int'(cfg.sf)) begin
            gen_chip[f]   = 0;
            gen_symbol[f] = gen_symbol[f] + 1;
          end
          finger_next[f] = (finger_next[f] + 2) & INDEX_MASK;
        end
      end
    end
    index_seen <= index;
  end

  // Output monitors
  typedef struct {
    longint       cycle;
    carrier_cmd_t cmd;
  } carrier_log_t;

  // FLL bias of every hand-off, from the word, finger 0's start and the index of the last sample
  // on the old word
  localparam int INDEX_HISTORY = 65536;
  longint index_history       [INDEX_HISTORY];
  longint bias_set_cycle = -1;
  longint bias_start = 0;
  longint bias_offset = 0;
  bit     bias_due = 0;
  int     bias_count = 0;
  int     bias_nonzero = 0;

  function automatic longint expected_bias();
    longint centre = index_history[(bias_set_cycle+BIAS_INDEX_CYCLES)%INDEX_HISTORY] +
        RRC_DELAY_SAMPLES;
    longint gap = (centre - bias_start) & INDEX_MASK;
    longint chips;
    longint lag;
    longint size;
    if (gap >= (64'd1 << (INDEX_W - 1))) gap -= 64'd1 << INDEX_W;
    if (gap <= 0) return 0;
    chips = (gap + 1) / 2;
    if (chips > longint'(cfg.dump_chips)) chips = longint'(cfg.dump_chips);
    lag  = chips * (gap - chips + 1);
    size = bias_offset < 0 ? -bias_offset : bias_offset;
    size = (size * lag + 32 * longint'(cfg.dump_chips)) / (64 * longint'(cfg.dump_chips));
    return bias_offset < 0 ? -size : size;
  endfunction

  always @(posedge clk) begin
    index_history[cyc%INDEX_HISTORY] = longint'(index);
    if (rst_n && state == CH_HANDOFF && carrier_cmd.set_valid) begin
      bias_set_cycle = cyc;
      bias_offset = (longint'(carrier_cmd.set_freq) - longint'(cfg.search_centre)) & 64'hFFFF_FFFF;
      if (bias_offset >= 64'h8000_0000) bias_offset -= 64'h1_0000_0000;
      bias_offset = bias_offset / 16384;
    end
    if (rst_n && state == CH_HANDOFF && finger_cmd.assign_valid && finger_cmd.finger == 0) begin
      bias_start = longint'(finger_cmd.start_index);
    end
    if (rst_n && finger_cmd.release_valid && finger_cmd.finger == 0) bias_due = 0;
    if (rst_n && dwell_event.handoff) begin
      expect_true(!bias_due, "no FLL bias after the hand-off before");
      bias_due = 1;
    end
    if (rst_n && carrier_cmd.fll_bias_valid) begin
      longint want;
      want = expected_bias();
      bias_count++;
      if (want != 0) bias_nonzero++;
      expect_true(bias_due, "FLL bias with no hand-off");
      expect_true(cyc - bias_set_cycle >= BIAS_INDEX_CYCLES, "FLL bias before the word was read");
      expect_true(longint'($signed(carrier_cmd.fll_bias)) == want, $sformatf(
                  "FLL bias %0d, expected %0d (offset %0d/128 bin, start %0d, old word to %0d)",
                  $signed(
                      carrier_cmd.fll_bias
                  ),
                  want,
                  bias_offset,
                  bias_start,
                  index_history[(bias_set_cycle+BIAS_INDEX_CYCLES)%INDEX_HISTORY]
                  ));
      bias_due = 0;
    end
  end
  carrier_log_t                carrier_log    [$];
  logic         [FINGER_W-1:0] main_log       [$];
  longint                      main_log_cycle [$];
  logic         [FINGER_W-1:0] main_seen = '0;

  // Log every change of the main finger
  always @(posedge clk) begin
    if (rst_n && main_finger != main_seen) begin
      main_log.push_back(main_finger);
      main_log_cycle.push_back(cyc);
    end
    main_seen = main_finger;
  end

  longint         lost_cycle = -1;
  bit             any_locked_q = 0;
  int             boundary_count = 0;
  int             false_alarm_count = 0;
  int             handoff_count = 0;
  int             lock_loss_count = 0;
  int             reacq_count = 0;
  int             reacq_timeout_count = 0;
  longint         last_boundary_cycle = -1;
  longint         last_handoff_cycle = -1;
  longint         last_reacq_timeout_cycle = -1;
  channel_state_e state_q;
  longint         state_cycle                   [channel_state_e];
  int             reacq_symbols = 0;
  longint         reacq_symbol_cycle = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (carrier_cmd != '0) begin
        carrier_log_t entry;
        entry.cycle = cyc;
        entry.cmd   = carrier_cmd;
        carrier_log.push_back(entry);
      end
      if (dwell_event.boundary) begin
        boundary_count++;
        last_boundary_cycle = cyc;
      end
      if (dwell_event.false_alarm) false_alarm_count++;
      if (dwell_event.handoff) begin
        handoff_count++;
        last_handoff_cycle = cyc;
        handoff_index = longint'(index);
        first_path_due = 1;
      end
      if (dwell_event.lock_loss) begin
        lock_loss_count++;
        expect_true(cyc == lost_cycle + 1, $sformatf(
                    "lock loss event %0d cycles after the loss", cyc - lost_cycle));
      end
      if (dwell_event.reacq) begin
        reacq_count++;
        expect_true(cyc == lost_cycle + 1, $sformatf(
                    "reacq event %0d cycles after the loss", cyc - lost_cycle));
      end
      // Cycle in which the last locked finger dropped its lock
      begin
        bit any;
        any = 0;
        foreach (finger_status[f]) any |= finger_status[f].active && finger_status[f].locked;
        if (any_locked_q && !any) lost_cycle = cyc;
        any_locked_q = any;
      end
      if (dwell_event.reacq_timeout) begin
        reacq_timeout_count++;
        last_reacq_timeout_cycle = cyc;
      end
      if (state != state_q) state_cycle[state] = cyc;

      if (state == CH_REACQ && finger_status[main_finger].chip_valid &&
          finger_status[main_finger].sym_start && !any_finger_locked()) begin
        reacq_symbols++;
        if (reacq_symbols == int'(cfg.reacq_timeout)) reacq_symbol_cycle = cyc;
      end
      if (state != CH_REACQ) reacq_symbols = 0;
      expect_true(tracking == (state == CH_TRACK || state == CH_REACQ),
                  "o_tracking disagrees with the state");
      state_q <= state;
    end else begin
      state_q <= CH_IDLE;
    end
    cyc <= cyc + 1;
  end

  // Rising edges of the command valids
  longint gen_rise_cycle[$];
  gen_op_e gen_rise_op[$];
  longint acq_rise_cycle[$];
  acq_run_e acq_rise_mode[$];
  logic gen_valid_q, acq_valid_q;
  bit acq_in_reacq = 0;
  bit acq_out_reacq = 0;
  bit acq_in_check = 0;
  bit acq_out_check = 0;

  // Fade check of the main finger, kept from the outputs and the engine's results: open from an
  // entry to REACQ or a fall of the main finger's lock count from lock_max, closed by a main change,
  // by a burst end or by a path result that finds the main finger at lock_max with no side-lobe cell
  // (2 or 3 offsets from N/2) over twice its own cell (within one offset)
  bit check_open = 0;
  bit check_own_seen = 0;
  int check_held_main = -1;
  channel_state_e check_state_q = CH_IDLE;
  logic [FINGER_W-1:0] check_main_q = '0;

  function automatic bit main_holds();
    return finger_status[main_finger].active && finger_status[main_finger].locked &&
        finger_status[main_finger].lock_count >= cfg.lock_max;
  endfunction

  function automatic void check_result(acq_result_t r);
    longint own = 0;
    bit own_found = 0;
    bit lobe_over = 0;
    int centre = int'(cfg.acq_window) / 2;
    for (int i = 0; i < NUM_PEAKS; i++) begin
      int distance = int'(r.peak[i].location.offset) - centre;
      if (r.peak[i].valid && distance >= -1 && distance <= 1 && !own_found) begin
        own = longint'(r.peak[i].energy);
        own_found = 1;
      end
    end
    for (int i = 0; i < NUM_PEAKS; i++) begin
      int distance = int'(r.peak[i].location.offset) - centre;
      if (r.peak[i].valid && (distance == 2 || distance == 3 || distance == -2 || distance == -3) &&
          longint'(r.peak[i].energy) > 2 * own)
        lobe_over = 1;
    end
    if (own_found) check_own_seen = 1;
    if (main_holds() && !lobe_over) check_open = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (state == CH_REACQ && check_state_q != CH_REACQ) check_open = 1;
      if (state == CH_TRACK && check_held_main == int'(main_finger) && !main_holds() &&
          !burst_event.ending)
        check_open = 1;
      if (main_finger != check_main_q || !(state == CH_TRACK || state == CH_REACQ)) begin
        check_open = 0;
        check_own_seen = 0;
      end
      if (!check_open) check_own_seen = 0;
      check_held_main = main_holds() ? int'(main_finger) : -1;
    end else begin
      check_open = 0;
      check_own_seen = 0;
      check_held_main = -1;
    end
    check_state_q = rst_n ? state : CH_IDLE;
    check_main_q  = main_finger;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (gen_cmd_valid && !gen_valid_q) begin
        gen_rise_cycle.push_back(cyc);
        gen_rise_op.push_back(gen_cmd.op);
      end
      if (acq_cmd_valid && !acq_valid_q) begin
        acq_rise_cycle.push_back(cyc);
        acq_rise_mode.push_back(acq_cmd.mode);
        acq_valid_since <= cyc;
      end

      // Note the states from the cycle before a command is presented to its acceptance
      if (!acq_cmd_valid || !acq_valid_q) begin
        acq_in_reacq  = state_q == CH_REACQ;
        acq_out_reacq = state_q != CH_REACQ;
        acq_in_check  = check_open;
        acq_out_check = !check_open || check_own_seen;
      end
      if (state == CH_REACQ) acq_in_reacq = 1;
      else acq_out_reacq = 1;
      if (check_open) acq_in_check = 1;
      else acq_out_check = 1;
    end
    gen_valid_q <= rst_n && gen_cmd_valid;
    acq_valid_q <= rst_n && acq_cmd_valid;
  end

  // Report every step of the channel with +trace
  always @(posedge clk) begin
    if (trace && u_dut.step_r != $past(u_dut.step_r))
      $display("[%0d] channel: %s, %s", cyc, u_dut.state_r.name(), u_dut.step_r.name());
  end

  // Watchdog
  always @(posedge clk) begin
    if (cyc > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cyc);
      $finish;
    end
  end

  // Burst events
  task automatic pulse_burst(input string kind);
    @(negedge clk);
    case (kind)
      "start":     burst_event.start <= 1'b1;
      "uw_found":  burst_event.uw_found <= 1'b1;
      "uw_miss":   burst_event.uw_miss <= 1'b1;
      "complete":  burst_event.complete <= 1'b1;
      "truncated": burst_event.truncated <= 1'b1;
      "aborted":   burst_event.aborted <= 1'b1;
      default:     $display("bench: unknown burst event %s", kind);
    endcase
    if (kind == "start") burst_event.in_burst <= 1'b1;
    if (kind inside {"uw_miss", "complete", "truncated", "aborted"}) begin
      burst_event.in_burst <= 1'b0;
      burst_event.ending   <= 1'b0;
    end
    @(negedge clk);
    burst_event.start     <= 1'b0;
    burst_event.uw_found  <= 1'b0;
    burst_event.uw_miss   <= 1'b0;
    burst_event.complete  <= 1'b0;
    burst_event.truncated <= 1'b0;
    burst_event.aborted   <= 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_handoff(input int previous, input longint limit);
    longint start = cyc;
    while (handoff_count == previous && cyc - start < limit) @(posedge clk);
    expect_true(handoff_count == previous + 1, "no hand-off within the limit");
  endtask

  task automatic wait_state(input channel_state_e want, input longint limit);
    longint start = cyc;
    while (state != want && cyc - start < limit) @(posedge clk);
    expect_true(state == want, $sformatf("state %s not reached (now %s)", want.name(), state.name()
                ));
  endtask

  // Peak list functions
  function automatic peak_t make_peak(input bit valid, input int energy, input int offset,
                                      input int bin);
    peak_t p;
    p.valid = valid;
    p.energy = ACQ_CELL_W'(energy);
    p.location.offset = OFFSET_W'(offset);
    p.location.bin = BIN_W'(bin);
    p.flat = 1'b0;
    p.energy_below = ACQ_CELL_W'($urandom_range(energy, 0));
    p.energy_above = ACQ_CELL_W'($urandom_range(energy, 0));
    return p;
  endfunction

  // Carrier fraction in 1/128 bin, the spec's parabola through the bin magnitudes
  function automatic longint magnitude(input longint energy);
    longint m = longint'($sqrt(real'(energy * 256)));
    while (m * m > energy * 256) m--;
    while ((m + 1) * (m + 1) <= energy * 256) m++;
    return m;
  endfunction

  function automatic longint carrier_fraction(input peak_t p);
    longint below = magnitude(longint'(p.energy_below));
    longint centre = magnitude(longint'(p.energy));
    longint above = magnitude(longint'(p.energy_above));
    longint num = above - below;
    longint den = 2 * (2 * centre - above - below);
    longint size = (num < 0) ? -num : num;
    longint q;
    if (den <= 0 || num == 0) return 0;
    q = (2 * size >= den) ? 64 : (size * 128) / den;
    return (num < 0) ? -q : q;
  endfunction

  // A fraction that is zero or half a bin skips the divide
  function automatic bit fraction_short(input peak_t p);
    longint below = magnitude(longint'(p.energy_below));
    longint centre = magnitude(longint'(p.energy));
    longint above = magnitude(longint'(p.energy_above));
    longint num = above - below;
    longint den = 2 * (2 * centre - above - below);
    return den <= 0 || num == 0 || 2 * (num < 0 ? -num : num) >= den;
  endfunction

  // A flat cell fails level 1 when M is 128 or more
  function automatic bit flat_refused(input peak_t peak, input int level);
    return level == 1 && cfg.acq_segments > 5'd1 && peak.flat;
  endfunction

  // A level-1 cell more than 1.5 times the strongest of the round before fails when every round
  // holds every code phase
  function automatic bit growth_active();
    return cfg.acq_segments > 5'd1 && !cfg.triggered &&
        longint'(cfg.acq_window) >= 2 * longint'(cfg.code_period);
  endfunction

  function automatic bit grown(input peak_t peak, input longint reference);
    return growth_active() && 2 * longint'(peak.energy) > 3 * reference;
  endfunction

  // A round would lose a valid cell to the growth rule against the last round of the stream
  function automatic bit growth_refuses(input acq_result_t r);
    for (int i = 0; i < NUM_PEAKS; i++)
    if (r.peak[i].valid && grown(r.peak[i], growth_last)) return 1;
    return 0;
  endfunction

  // Round with the plan's strongest cell at peak 0, every cell flat so that none passes level 1
  function automatic plan_t steady_round(input plan_t p);
    plan_t  steady = p;
    longint strongest = 0;
    for (int i = 0; i < NUM_PEAKS; i++) begin
      if (p.result.peak[i].valid && p.result.peak[i].energy > strongest)
        strongest = p.result.peak[i].energy;
      steady.result.peak[i].flat = 1'b1;
    end
    steady.result.peak[0].valid = 1'b1;
    steady.result.peak[0].energy = ACQ_CELL_W'(strongest);
    steady.on_paths = 0;
    return steady;
  endfunction

  // Energy just above or below the level threshold for this noise sum
  function automatic int edge_energy(input longint thresh, input longint noise, input bit pass,
                                     input int margin);
    longint need;
    longint window = longint'(cfg.acq_window);
    need = (((thresh * noise) >> 8) + 16 * window - 1) / (16 * window);
    if (pass) need = need + margin;
    else need = need - 1 - margin;
    if (need < 0) need = 0;
    if (need > 65535) need = 65535;
    return int'(need);
  endfunction

  function automatic plan_t make_plan(input longint noise, input int latency, input longint age);
    plan_t p;
    p.result = '0;
    p.result.noise_sum = NOISE_W'(noise);
    p.result.ref_phase = CODE_PHASE_W'($urandom_range(int'(cfg.code_period) - 1));
    p.latency = latency;
    p.age = age;
    return p;
  endfunction

  // Expected winner of a result at level l: strongest pass, ties to the lower index
  function automatic int expected_best(input acq_result_t r, input int level,
                                       input logic [NUM_PEAKS-1:0] mask);
    int best = -1;
    for (int i = 0; i < NUM_PEAKS; i++) begin
      if (mask[i] && r.peak[i].valid && !flat_refused(
              r.peak[i], level
          ) && passes(
              r.peak[i].energy, cfg.acq_window, cfg.level[level-1].thresh, r.noise_sum
          )) begin
        if (best < 0 || r.peak[i].energy > r.peak[best].energy) best = i;
      end
    end
    return best;
  endfunction

  function automatic logic [NUM_PEAKS-1:0] expected_pass(input acq_result_t r, input int level,
                                                         input logic [NUM_PEAKS-1:0] mask);
    logic [NUM_PEAKS-1:0] m = '0;
    for (int i = 0; i < NUM_PEAKS; i++) begin
      m[i] = mask[i] && r.peak[i].valid && !flat_refused(r.peak[i], level) &&
          passes(r.peak[i].energy, cfg.acq_window, cfg.level[level-1].thresh, r.noise_sum);
    end
    return m;
  endfunction

  // Result the last hand-off was computed from
  function automatic int handoff_result_index();
    for (int i = result_log.size() - 1; i >= 0; i--) begin
      if (result_cycle[i] < last_handoff_cycle && result_log[i].mode != ACQ_RUN_PATH) return i;
    end
    return -1;
  endfunction

  function automatic longint handoff_result_cycle();
    int i = handoff_result_index();
    return i < 0 ? -1 : result_cycle[i];
  endfunction

  function automatic acq_result_t handoff_result();
    int i = handoff_result_index();
    return i < 0 ? '0 : result_log[i];
  endfunction

  // Reduction steps of the jump phase: one per bit of the unreduced phase above the period's top bit
  function automatic int reduce_steps(input acq_result_t r, input longint k);
    longint wide = longint'(r.ref_phase) + span_of(cfg) - 1 + k;
    int wide_top = 0;
    int period_top = 0;
    for (int b = 1; b < 40; b++) begin
      if ((wide >> b) & 1) wide_top = b;
      if ((longint'(cfg.code_period) >> b) & 1) period_top = b;
    end
    return (wide_top > period_top ? wide_top - period_top : 0) + 1;
  endfunction

  // Cycles from a round's result to the end of the early arithmetic on its peak 0, which starts
  // in the cycle after the result and ends with the later of the arithmetic and the fraction
  function automatic longint early_busy(input int i);
    acq_result_t r = result_log[i];
    longint s_c = (longint'(r.dwell_start) + longint'(r.peak[0].location.offset)) & INDEX_MASK;
    longint d = (index_history[(result_cycle[i]+1)%INDEX_HISTORY] + handoff_lead() - s_c) &
        INDEX_MASK;
    longint k;
    longint arith;
    longint fraction = fraction_short(r.peak[0]) ? FRACTION_CYCLES_SHORT : FRACTION_CYCLES;
    if (d >= (64'd1 << (INDEX_W - 1))) d -= 64'd1 << INDEX_W;
    k = (d > 0) ? (d + 1) / 2 : 0;
    arith = ARITH_BASE_CYCLES + reduce_steps(r, k);
    return 1 + ((arith > fraction) ? arith : fraction);
  endfunction

  // Early arithmetic on peak 0 of a level-1 round, which starts only when the one of the round
  // before has ended with its fraction. The cycle from which the hand-off unit is idle again.
  function automatic longint early_busy_until();
    longint busy_until = -1;
    for (int i = 0; i < result_log.size() && result_cycle[i] <= handoff_result_cycle(); i++) begin
      if (result_log[i].mode == ACQ_RUN_SEARCH && result_cycle[i] >= busy_until) begin
        busy_until = result_cycle[i] + early_busy(i);
      end
    end
    return busy_until;
  endfunction

  function automatic bit early_started();
    longint busy_until = -1;
    bit started = 0;
    for (int i = 0; i < result_log.size() && result_cycle[i] <= handoff_result_cycle(); i++) begin
      if (result_log[i].mode == ACQ_RUN_SEARCH) begin
        started = result_cycle[i] >= busy_until;
        if (started) busy_until = result_cycle[i] + early_busy(i);
      end
    end
    return started;
  endfunction

  // Jump of a level-1 hand-off on peak 0, whose arithmetic starts with detection
  function automatic int early_jump_delay(input acq_result_t r, input longint k);
    return EARLY_JUMP_DELAY + reduce_steps(r, k);
  endfunction

  // Jump of any other hand-off, whose arithmetic starts after the verdict once the unit is idle
  function automatic int late_jump_delay(input acq_result_t r, input longint k);
    longint idle = early_busy_until() - handoff_result_cycle();
    if (int'(cfg.acq_levels) > 1) return VERIFY_JUMP_DELAY + reduce_steps(r, k);
    if (idle < LATE_JUMP_DELAY - RETRY_WAIT) idle = LATE_JUMP_DELAY - RETRY_WAIT;
    return int'(idle) + RETRY_WAIT + reduce_steps(r, k);
  endfunction

  // Check one hand-off against the bench's own arithmetic
  task automatic check_handoff(input acq_result_t r, input int chosen);
    longint s_c, p_c, k, s_t, period, phase, want_freq;
    gen_cmd_t jump;
    longint jump_cycle;
    finger_log_t assign_entry;
    bit found_jump = 0, found_assign = 0, found_set = 0, found_fll = 0;
    longint set_cycle = -1, fll_cycle = -1;
    carrier_cmd_t set_cmd;
    int bin;

    period = longint'(cfg.code_period);
    s_c = (longint'(r.dwell_start) + longint'(r.peak[chosen].location.offset)) & INDEX_MASK;
    p_c = (longint'(r.ref_phase) + span_of(cfg) - 1) % period;

    for (int i = gen_log.size() - 1; i >= 0; i--) begin
      if (gen_log[i].op == GEN_JUMP && gen_log_cycle[i] < last_handoff_cycle &&
          gen_log_cycle[i] > handoff_result_cycle()) begin
        jump = gen_log[i];
        jump_cycle = gen_log_cycle[i];
        found_jump = 1;
        break;
      end
    end
    for (int i = finger_log.size() - 1; i >= 0; i--) begin
      if (finger_log[i].cmd.assign_valid && found_jump && finger_log[i].cycle > jump_cycle &&
          finger_log[i].cycle <= last_handoff_cycle) begin
        assign_entry = finger_log[i];
        found_assign = 1;
        break;
      end
    end
    for (int i = carrier_log.size() - 1; i >= 0; i--) begin
      if (!found_assign || carrier_log[i].cycle <= handoff_result_cycle()) break;
      if (carrier_log[i].cmd.fll_start && carrier_log[i].cycle > assign_entry.cycle) begin
        found_fll = 1;
        fll_cycle = carrier_log[i].cycle;
      end
      if (carrier_log[i].cmd.set_valid && carrier_log[i].cycle <= last_handoff_cycle) begin
        found_set = 1;
        set_cycle = carrier_log[i].cycle;
        set_cmd   = carrier_log[i].cmd;
      end
    end

    expect_true(found_jump, "no generator jump before the hand-off");
    expect_true(found_assign, "no finger assignment at the hand-off");
    expect_true(found_set && found_fll, "no carrier set and FLL start at the hand-off");
    if (!(found_jump && found_assign && found_set && found_fll)) return;

    s_t = longint'(assign_entry.cmd.start_index);
    k = ((s_t - s_c) & INDEX_MASK) / 2;
    phase = (p_c + k) % period;
    bin = int'(r.peak[chosen].location.bin);
    if (bin >= 8) bin -= 16;
    want_freq = (longint'(cfg.search_centre) + longint'(bin) * 64'h20_0000 +
                 carrier_fraction(r.peak[chosen]) * 64'h4000) & 64'hFFFF_FFFF;

    expect_true(jump.gen == 0 && jump.op == GEN_JUMP, "jump not on generator 0");
    expect_true(assign_entry.cmd.finger == 0, "hand-off finger is not 0");
    expect_true(((s_t - s_c) & INDEX_MASK) < (64'd1 << 40) && (((s_t - s_c) & INDEX_MASK) % 2) == 0,
                $sformatf("start index %0d is not s_c %0d plus an even count", s_t, s_c));
    expect_true(longint'(jump.phase) == phase, $sformatf(
                "jump phase %0d, expected %0d (p_c %0d, k %0d)", jump.phase, phase, p_c, k));
    expect_true(((s_t - assign_entry.index) & INDEX_MASK) <= handoff_lead() + 2, $sformatf(
                "start index %0d too far ahead of %0d", s_t, assign_entry.index));
    expect_true(assign_entry.cmd.nco_phase == '0 && assign_entry.cmd.nco_freq == 32'h8000_0000,
                "hand-off NCO phase or frequency");
    expect_true(jump_cycle < assign_entry.cycle, "finger assigned before its jump was accepted");
    expect_true(longint'(set_cmd.set_freq) == want_freq, $sformatf(
                "carrier word %h, expected %h", set_cmd.set_freq, want_freq));
    expect_true(
        fll_cycle == ((set_cycle > assign_entry.cycle) ? set_cycle : assign_entry.cycle) + 2,
        $sformatf(
        "FLL start %0d cycles after the assignment and %0d after the word",
        fll_cycle - assign_entry.cycle,
        fll_cycle - set_cycle
        ));
    expect_true(fll_cycle == last_handoff_cycle, "hand-off event not with the FLL start");
    expect_true(assign_entry.cycle == jump_cycle + 2,
                "assignment not 2 cycles after the jump was accepted");
    if (int'(cfg.acq_levels) <= 1 && chosen == 0 && early_started()) begin
      longint word_delay = fraction_short(r.peak[chosen]) ? WORD_CYCLES_SHORT : WORD_CYCLES;
      expect_true(set_cycle == handoff_result_cycle() + 1 + word_delay, $sformatf(
                  "carrier word %0d cycles after the result, expected %0d",
                  set_cycle - handoff_result_cycle(),
                  1 + word_delay
                  ));
    end
    // The first jump follows the result by the detection and hand-off arithmetic
    begin
      longint first_rise = -1;
      foreach (gen_rise_cycle[i]) begin
        if (first_rise < 0 && gen_rise_op[i] == GEN_JUMP && gen_rise_cycle[i] > handoff_result_cycle() &&
            gen_rise_cycle[i] < last_handoff_cycle) begin
          first_rise = gen_rise_cycle[i];
        end
      end
      if (int'(cfg.acq_levels) <= 1 && chosen == 0 && early_started()) begin
        expect_true(first_rise == handoff_result_cycle() + early_jump_delay(r, k), $sformatf(
                    "first jump %0d cycles after the result, expected %0d",
                    first_rise - handoff_result_cycle(),
                    early_jump_delay(
                        r, k
                    )
                    ));
      end else begin
        expect_true(first_rise == handoff_result_cycle() + late_jump_delay(r, k), $sformatf(
                    "first jump %0d cycles after the result, expected %0d",
                    first_rise - handoff_result_cycle(),
                    late_jump_delay(
                        r, k
                    )
                    ));
      end
    end
    expect_true(main_finger == 0, "main finger is not 0 after the hand-off");
  endtask

  // Drive a burst end and check the guard time
  longint last_end_cycle;

  task automatic end_burst_checked(input string kind);
    longint end_cycle;
    int boundaries = boundary_count;
    int releases = 0;
    int restore = 0;
    pulse_burst(kind);
    end_cycle = cyc - 1;
    last_end_cycle = end_cycle;
    wait_cycles(GUARD_CYCLES + 2);
    expect_true(state_cycle.exists(CH_SEARCH
                ) && state_cycle[CH_SEARCH] > end_cycle &&
                    state_cycle[CH_SEARCH] <= end_cycle + SEARCH_CYCLES,
                $sformatf("%s: SEARCH not within %0d cycles of the end event", kind, SEARCH_CYCLES
                ));
    expect_true(boundary_count == boundaries + 1 && last_boundary_cycle == state_cycle[CH_SEARCH],
                $sformatf("%s: boundary not pulsed on entry to SEARCH", kind));
    foreach (finger_log[i]) begin
      if (finger_log[i].cycle > end_cycle && finger_log[i].cycle <= end_cycle + GUARD_CYCLES &&
          finger_log[i].cmd.release_valid) begin
        expect_true(int'(finger_log[i].cmd.finger) == releases, "releases out of order");
        releases++;
      end
    end
    foreach (carrier_log[i]) begin
      if (carrier_log[i].cycle > end_cycle && carrier_log[i].cycle <= end_cycle + GUARD_CYCLES &&
          carrier_log[i].cmd.restore)
        restore++;
    end
    expect_true(releases == NUM_FINGERS, $sformatf(
                "%s: %0d releases within the guard time", kind, releases));
    expect_true(restore == 1, $sformatf("%s: carrier restore count %0d", kind, restore));
  endtask

  // Prepare a result with one strong candidate and random others below the threshold
  function automatic plan_t single_detection(input int level, output int chosen);
    plan_t  p;
    longint noise = longint'($urandom_range(2_000_000, 200_000));
    longint thresh = longint'(cfg.level[level-1].thresh);
    p = make_plan(noise, $urandom_range(400, 150), $urandom_range(200, 0));
    chosen = $urandom_range(NUM_PEAKS - 1);
    for (int i = 0; i < NUM_PEAKS; i++) begin
      p.result.peak[i] = make_peak(
          $urandom_range(
              1
          ),
          edge_energy(
              thresh, noise, 0, $urandom_range(20)
          ),
          $urandom_range(
              int'(cfg.acq_window) - 1
          ),
          $urandom_range(
              15)
      );
    end
    p.result.peak[chosen] = make_peak(
        1,
        edge_energy(
            thresh, noise, 1, $urandom_range(30)
        ),
        $urandom_range(
            int'(cfg.acq_window) - 1
        ),
        $urandom_range(
            15)
    );
    return p;
  endfunction

  // Cases
  task automatic case_level1();
    int chosen;
    plan_t p;
    cfg.acq_levels = LEVEL_W'(1);
    for (int run = 0; run < 12; run++) begin
      int previous = handoff_count;
      int rounds_before = acq_log.size();
      // Vary the code and the search geometry
      cfg.code_period   = CODE_PHASE_W'(run % 3 == 0 ? 31 : (run % 3 == 1 ? 1023 : 262143));
      cfg.acq_segments  = 5'($urandom_range(16, 1));
      cfg.search_centre = $urandom();
      if (run == 0) begin
        // A round with no detection first
        p = make_plan(500_000, 200, 0);
        plan_q.push_back(p);
      end
      p = single_detection(1, chosen);
      plan_q.push_back(p);
      if (run == 0) begin
        @(negedge clk);
        ctrl.enable <= 1'b1;
      end
      // Hold the first jump long enough that the hand-off must be computed again
      if (run == 5) jump_stall = 400;
      wait_handoff(previous, 20000);
      check_handoff(handoff_result(), chosen);
      if (run == 5) begin
        int jumps = 0;
        for (int i = 0; i < gen_log.size(); i++) begin
          if (gen_log[i].op == GEN_JUMP && gen_log_cycle[i] > handoff_result_cycle()) jumps++;
        end
        expect_true(jumps == 2, $sformatf("%0d jumps after a late acceptance, expected 2", jumps));
      end
      if (run == 0) begin
        // The second round follows in the same stream, with no command and no boundary
        expect_true(acq_log.size() == 1 && !acq_log[0].new_round && acq_log[0].stream,
                    "two rounds did not run as one stream");
        expect_true(boundary_count == 1, $sformatf(
                    "boundary count %0d after two rounds", boundary_count));
      end
      expect_true(
          acq_log[acq_log.size()-1].mode == ACQ_RUN_SEARCH &&
                  acq_log[acq_log.size()-1].dwells == cfg.level[0].dwells &&
                  acq_log[acq_log.size()-1].stream && acq_aborts > 0,
          "search stream command, aborted at the hand-off");
      wait_cycles(2);
      expect_true(state == CH_TRACK, "not in TRACK after the hand-off");
      pulse_burst("start");
      wait_cycles($urandom_range(50, 5));
      end_burst_checked("complete");
      expect_true(acq_log.size() > rounds_before, "no run after the burst");
    end
  endtask

  // A verify location is the previous one less the gap, or one sample later because channel
  // control reads the index one cycle before the engine takes the command
  task automatic case_tree3();
    plan_t p;
    int true_index, false_index;
    int previous;
    int first_runs;
    logic [NUM_PEAKS-1:0] mask;
    longint noise;

    cfg.acq_levels = LEVEL_W'(3);
    cfg.level[0].thresh = THRESH_W'('h0600);
    cfg.level[1].thresh = THRESH_W'('h0A00);
    cfg.level[2].thresh = THRESH_W'('h0C00);
    cfg.level[0].dwells = ACQ_DWELLS_W'(2);
    cfg.level[1].dwells = ACQ_DWELLS_W'(5);
    cfg.level[2].dwells = ACQ_DWELLS_W'(9);

    // Round 1: one level-1 pass that dies at level 2
    acq_open_ready_pct = 100;
    noise = 1_000_000;
    p = make_plan(noise, 250, 0);
    false_index = 2;
    for (int i = 0; i < NUM_PEAKS; i++)
      p.result.peak[i] = make_peak(1, edge_energy(cfg.level[0].thresh, noise, 0, i), 10 * i, i);
    p.result.peak[false_index] = make_peak(1, edge_energy(cfg.level[0].thresh, noise, 1, 0), 77, 3);
    plan_q.push_back(p);
    p = make_plan(noise, 250, 0);
    p.result.peak[false_index] = make_peak(1, edge_energy(cfg.level[1].thresh, noise, 0, 0), 78, 3);
    verify_plan_q.push_back(p);

    // Round 2: a true candidate through three levels and a false one dying at level 2
    p = make_plan(noise, 250, 0);
    true_index = 0;
    false_index = 1;
    for (int i = 0; i < NUM_PEAKS; i++) p.result.peak[i] = make_peak(0, 0, 0, 0);
    p.result.peak[0] = make_peak(1, edge_energy(cfg.level[0].thresh, noise, 1, 40), 120, 14);
    p.result.peak[1] = make_peak(1, edge_energy(cfg.level[0].thresh, noise, 1, 3), 93, 1);
    p.result.peak[2] = make_peak(1, edge_energy(cfg.level[0].thresh, noise, 0, 0), 200, 5);
    plan_q.push_back(p);
    p = make_plan(noise, 250, 0);
    p.result.peak[0] = make_peak(1, edge_energy(cfg.level[1].thresh, noise, 1, 2), 121, 15);
    p.result.peak[1] = make_peak(1, edge_energy(cfg.level[1].thresh, noise, 0, 0), 94, 1);
    verify_plan_q.push_back(p);
    p = make_plan(noise, 250, 0);
    p.result.peak[0] = make_peak(1, edge_energy(cfg.level[2].thresh, noise, 1, 1), 122, 0);
    verify_plan_q.push_back(p);

    previous = handoff_count;
    @(negedge clk);
    ctrl.enable <= 1'b1;
    wait_handoff(previous, 40000);

    // Level 2 waits behind the round and level 3 behind level 2, all at the round's locations
    expect_true(acq_log.size() == 6, $sformatf("%0d runs, expected 6", acq_log.size()));
    if (acq_log.size() == 6) begin
      expect_true(acq_log[0].mode == ACQ_RUN_SEARCH && acq_log[0].stream && acq_log[0].dwells == 2,
                  "run 0: search stream of K1 dwells");
      expect_true(
          acq_log[1].mode == ACQ_RUN_VERIFY && acq_log[1].dwells == 5 &&
                  acq_log[1].verify_mask == 8'b0000_0100 &&
                  acq_log[1].verify_location[2].offset == 77 &&
                  acq_log[1].verify_location[2].bin == 3,
          "run 1: level 2 of candidate 2 at 77");
      expect_true(
          acq_log[2].mode == ACQ_RUN_VERIFY && acq_log[2].dwells == 9 &&
                  acq_log[2].verify_mask == 8'b0000_0100 &&
                  acq_log[2].verify_location[2].offset == 77,
          "run 2: level 3 queued behind level 2");
      expect_true(acq_log[3].mode == ACQ_RUN_SEARCH && acq_log[3].stream && !acq_log[3].new_round,
                  "run 3: the search restarts as a new stream");
      expect_true(
          acq_log[4].mode == ACQ_RUN_VERIFY && acq_log[4].dwells == 5 &&
                  acq_log[4].verify_mask == 8'b0000_0011 &&
                  acq_log[4].verify_location[0].offset == 120 &&
                  acq_log[4].verify_location[0].bin == 14 &&
                  acq_log[4].verify_location[1].offset == 93 &&
                  acq_log[4].verify_location[1].bin == 1,
          "run 4: level 2 of candidates 0 and 1 at 120 and 93");
      expect_true(
          acq_log[5].mode == ACQ_RUN_VERIFY && acq_log[5].dwells == 9 &&
                  acq_log[5].verify_mask == 8'b0000_0011 &&
                  acq_log[5].verify_location[0].offset == 120,
          "run 5: level 3 queued behind level 2 at the same locations");
    end
    expect_true(acq_queued_count == 4, $sformatf("%0d runs queued, expected 4", acq_queued_count));
    expect_true(false_alarm_count == 2, $sformatf("false alarms %0d, expected 2", false_alarm_count
                ));
    expect_true(boundary_count == 2, $sformatf(
                "boundaries %0d, expected 2 (entry and restart)", boundary_count));
    check_handoff(handoff_result(), true_index);
    first_runs = acq_log.size();
    pulse_burst("start");
    end_burst_checked("uw_miss");
  endtask

  task automatic case_flat();
    int chosen, flat_index, runs_before, previous;
    longint noise;
    plan_t  p;
    cfg.acq_levels   = LEVEL_W'(1);
    cfg.code_period  = CODE_PHASE_W'(31);
    cfg.acq_segments = 5'd2;

    // Round 0 passes on a flat cell alone, round 1 on a flat cell and a weaker sharp one
    $display("[%0d] flat: M = 128, a flat pass, then a flat and a sharp pass", cyc);
    p = single_detection(1, chosen);
    p.result.peak[chosen].flat = 1'b1;
    plan_q.push_back(p);
    p = single_detection(1, chosen);
    flat_index = (chosen + 1 + $urandom_range(NUM_PEAKS - 2)) % NUM_PEAKS;
    p.result.peak[flat_index] = make_peak(
        1,
        int'(p.result.peak[chosen].energy) + 1 + $urandom_range(
            200
        ),
        $urandom_range(
            int'(cfg.acq_window) - 1
        ),
        $urandom_range(
            15)
    );
    p.result.peak[flat_index].flat = 1'b1;
    plan_q.push_back(p);
    @(negedge clk);
    ctrl.enable <= 1'b1;
    wait_handoff(0, 20000);
    expect_true(handoff_result_index() == 1 + steady_rounds, $sformatf(
                "hand-off from result %0d, expected the second round after %0d steady rounds",
                handoff_result_index(),
                steady_rounds
                ));
    expect_true(acq_log.size() == 1 && acq_log[0].stream && boundary_count == 1,
                "a flat pass left the stream");
    check_handoff(handoff_result(), chosen);
    pulse_burst("start");
    wait_cycles($urandom_range(50, 5));
    end_burst_checked("complete");

    // With M = 64 every cell is flat, so a flat pass is handed off
    $display("[%0d] flat: M = 64, a flat pass", cyc);
    cfg.acq_segments = 5'd1;
    previous = handoff_count;
    p = single_detection(1, chosen);
    p.result.peak[chosen].flat = 1'b1;
    plan_q.push_back(p);
    wait_handoff(previous, 20000);
    check_handoff(handoff_result(), chosen);
    pulse_burst("start");
    wait_cycles($urandom_range(50, 5));
    end_burst_checked("complete");

    // Two levels: the flat cell is no candidate, and level 2 ignores the flag
    $display("[%0d] flat: two levels, a flat and a sharp pass at level 1", cyc);
    cfg.acq_segments = 5'd2;
    cfg.acq_levels = LEVEL_W'(2);
    cfg.level[1].dwells = ACQ_DWELLS_W'(3);
    acq_open_ready_pct = 100;
    noise = 1_000_000;
    runs_before = acq_log.size();
    previous = handoff_count;
    p = make_plan(noise, 250, 0);
    for (int i = 0; i < NUM_PEAKS; i++) p.result.peak[i] = make_peak(0, 0, 0, 0);
    p.result.peak[0] = make_peak(1, edge_energy(cfg.level[0].thresh, noise, 1, 60), 40, 2);
    p.result.peak[0].flat = 1'b1;
    p.result.peak[1] = make_peak(1, edge_energy(cfg.level[0].thresh, noise, 1, 5), 90, 13);
    plan_q.push_back(p);
    p = make_plan(noise, 250, 0);
    for (int i = 0; i < NUM_PEAKS; i++) p.result.peak[i] = make_peak(0, 0, 0, 0);
    p.result.peak[1] = make_peak(1, edge_energy(cfg.level[1].thresh, noise, 1, 2), 91, 13);
    p.result.peak[1].flat = 1'b1;
    verify_plan_q.push_back(p);
    wait_handoff(previous, 40000);
    expect_true(acq_log.size() == runs_before + 2, $sformatf(
                "%0d runs, expected 2", acq_log.size() - runs_before));
    if (acq_log.size() == runs_before + 2) begin
      expect_true(
          acq_log[runs_before+1].mode == ACQ_RUN_VERIFY &&
                  acq_log[runs_before+1].verify_mask == 8'b0000_0010 &&
                  acq_log[runs_before+1].verify_location[1].offset == 90,
          "level 2 not of the sharp candidate alone");
    end
    expect_true(false_alarm_count == 0, $sformatf("false alarms %0d, expected 0", false_alarm_count
                ));
    check_handoff(handoff_result(), 1);
    pulse_burst("start");
    end_burst_checked("complete");
  endtask

  // Level-1 round with one cell at peak 0 and no other
  function automatic plan_t growth_round(input longint noise, input int energy, input int offset);
    plan_t p = make_plan(noise, 250, 0);
    for (int i = 0; i < NUM_PEAKS; i++) p.result.peak[i] = make_peak(0, 0, 0, 0);
    p.result.peak[0] = make_peak(1, energy, offset, $urandom_range(15));
    return p;
  endfunction

  task automatic case_growth();
    longint noise = 1_000_000;
    int start, previous, base;
    plan_t side;
    cfg.acq_levels   = LEVEL_W'(1);
    cfg.code_period  = CODE_PHASE_W'(127);
    cfg.acq_segments = 5'd16;
    auto_steady      = 0;
    base             = edge_energy(cfg.level[0].thresh, noise, 1, 20);

    // A burst entering the filter: every round passes, but each is more than 1.5 times the one
    // before until the last, so only the last is handed off
    $display("[%0d] growth: N = 256 over P = 127, rounds growing until the filter is full", cyc);
    plan_q.push_back(growth_round(noise, base, 30));
    plan_q.push_back(growth_round(noise, 2 * base, 31));
    plan_q.push_back(growth_round(noise, 3 * base + 1, 32));
    plan_q.push_back(growth_round(noise, (3 * (3 * base + 1)) / 2, 33));
    @(negedge clk);
    ctrl.enable <= 1'b1;
    wait_handoff(0, 40000);
    expect_true(handoff_result_index() == 3, $sformatf(
                "hand-off from round %0d, expected round 3 (the first within 1.5 times)",
                handoff_result_index()
                ));
    check_handoff(handoff_result(), 0);
    pulse_burst("start");
    wait_cycles($urandom_range(50, 5));
    end_burst_checked("complete");

    // The first round of a new stream has no round before it, so it waits for the next
    $display("[%0d] growth: the first round of a stream waits for the second", cyc);
    previous = handoff_count;
    start = result_log.size();
    plan_q.push_back(growth_round(noise, 2 * base, 50));
    plan_q.push_back(growth_round(noise, 2 * base, 51));
    wait_handoff(previous, 40000);
    expect_true(handoff_result_index() == start + 1, $sformatf(
                "hand-off from result %0d, expected %0d", handoff_result_index(), start + 1));
    check_handoff(handoff_result(), 0);
    pulse_burst("start");
    wait_cycles($urandom_range(50, 5));
    end_burst_checked("complete");

    // A growing round passes none of its cells, also a weaker one within 1.5 times of the round
    // before, and the peak of the next round is handed off
    $display("[%0d] growth: a weaker cell of a growing round is not handed off", cyc);
    previous = handoff_count;
    start = result_log.size();
    plan_q.push_back(growth_round(noise, 2 * base, 60));
    side = growth_round(noise, 4 * base, 61);
    side.result.peak[1] = make_peak(1, 2 * base, 64, 3);
    plan_q.push_back(side);
    plan_q.push_back(growth_round(noise, 4 * base, 62));
    wait_handoff(previous, 40000);
    expect_true(handoff_result_index() == start + 2, $sformatf(
                "hand-off from result %0d, expected %0d", handoff_result_index(), start + 2));
    check_handoff(handoff_result(), 0);
    pulse_burst("start");
    wait_cycles($urandom_range(50, 5));
    end_burst_checked("complete");

    // With N below 2P a round does not hold every code phase, and the first pass is handed off
    $display("[%0d] growth: N = 256 below 2P = 1022, the first pass is handed off", cyc);
    cfg.code_period = CODE_PHASE_W'(511);
    previous = handoff_count;
    start = result_log.size();
    plan_q.push_back(growth_round(noise, 2 * base, 70));
    wait_handoff(previous, 40000);
    expect_true(handoff_result_index() == start, $sformatf(
                "hand-off from result %0d, expected %0d", handoff_result_index(), start));
    check_handoff(handoff_result(), 0);
    pulse_burst("start");
    wait_cycles($urandom_range(50, 5));
    end_burst_checked("complete");
  endtask

  task automatic case_bursts();
    string kinds[4] = '{"complete", "uw_miss", "truncated", "aborted"};
    int chosen;
    plan_t p;
    cfg.acq_levels   = LEVEL_W'(1);
    cfg.acq_segments = 5'(path_segments);
    @(negedge clk);
    ctrl.enable <= 1'b1;
    for (int b = 0; b < 10; b++) begin
      int previous = handoff_count;
      int gens_before;
      int afc_seen = 0;
      int runs_before;
      p = single_detection(1, chosen);
      plan_q.push_back(p);
      wait_handoff(previous, 20000);
      check_handoff(handoff_result(), chosen);
      pulse_burst("start");
      wait_cycles($urandom_range(100, 10));
      if (b % 2 == 0) begin
        int carrier_before = carrier_log.size();
        pulse_burst("uw_found");
        wait_cycles(2);
        for (int i = carrier_before; i < carrier_log.size(); i++)
        afc_seen += carrier_log[i].cmd.afc_start;
        expect_true(afc_seen == 1, "uw_found did not start the AFC once");
      end
      gens_before = gen_log.size();
      runs_before = acq_log.size();
      end_burst_checked(kinds[b%4]);
      // The next search resets the acquisition generator before its first run
      wait_cycles(600);
      begin
        longint reset_rise = -1, run_rise = -1, reset_accept = -1;
        foreach (gen_rise_cycle[i]) begin
          if (reset_rise < 0 && gen_rise_cycle[i] > last_end_cycle && gen_rise_op[i] == GEN_RESET)
            reset_rise = gen_rise_cycle[i];
        end
        foreach (acq_rise_cycle[i]) begin
          if (run_rise < 0 && acq_rise_cycle[i] > last_end_cycle && acq_rise_mode[i] == ACQ_RUN_SEARCH)
            run_rise = acq_rise_cycle[i];
        end
        foreach (gen_log[i]) begin
          if (reset_accept < 0 && gen_log_cycle[i] >= reset_rise && gen_log[i].op == GEN_RESET)
            reset_accept = gen_log_cycle[i];
        end
        expect_true(reset_rise >= last_end_cycle + 7, $sformatf(
                    "reset presented %0d cycles after the end", reset_rise - last_end_cycle));
        expect_true(run_rise == reset_accept + 2, $sformatf(
                    "first run presented %0d cycles after the reset", run_rise - reset_accept));
        if (reset_rise == last_end_cycle + 7 && reset_accept == reset_rise) begin
          expect_true(run_rise == last_end_cycle + 9, "first run not 9 cycles after the end event");
        end
      end
      // A command left over from the path search may be accepted first
      while (gens_before < gen_log.size() && gen_log[gens_before].op inside {GEN_COPY, GEN_SLEW})
      gens_before++;
      expect_true(
          gen_log.size() > gens_before && gen_log[gens_before].op == GEN_RESET &&
                  gen_log[gens_before].gen == GEN_W'(GEN_ACQ),
          "no GEN_RESET of the acquisition generator");
      expect_true(
          acq_log.size() > runs_before && !acq_log[runs_before].new_round &&
                  acq_log_cycle[runs_before] > gen_log_cycle[gens_before],
          $sformatf(
          "first run after the burst (%0d runs, was %0d, new_round %0d, at %0d, reset at %0d)",
          acq_log.size(),
          runs_before,
          acq_log[runs_before].new_round,
          acq_log_cycle[runs_before],
          gen_log_cycle[gens_before]
          ));
    end
    expect_true(fence_ends == 10 && fence_checked == 10, $sformatf(
                "%0d burst ends, %0d searches checked against the fence", fence_ends, fence_checked
                ));
  endtask

  task automatic case_lockloss();
    int chosen;
    plan_t p;
    int previous;
    cfg.acq_levels = LEVEL_W'(1);
    cfg.reacq_timeout = 16'd5;

    // Lock loss outside a burst
    p = single_detection(1, chosen);
    plan_q.push_back(p);
    previous = handoff_count;
    @(negedge clk);
    ctrl.enable <= 1'b1;
    wait_handoff(previous, 20000);
    wait_cycles(700);
    finger_lock_req[0] = 1;
    wait_cycles(100);
    expect_true(state == CH_TRACK && lock_loss_count == 0, "locked finger left TRACK");
    finger_lock_req[0] = 0;
    wait_cycles(GUARD_CYCLES + 4);
    expect_true(lock_loss_count == 1 && reacq_count == 0, "lock loss outside a burst not reported");
    expect_true(state == CH_SEARCH, "lock loss outside a burst did not return to SEARCH");

    // Lock loss inside a burst, then relock
    p = single_detection(1, chosen);
    plan_q.push_back(p);
    previous = handoff_count;
    wait_handoff(previous, 20000);
    pulse_burst("start");
    wait_cycles(700);
    finger_lock_req[0] = 1;
    wait_cycles(50);
    finger_lock_req[0] = 0;
    wait_cycles(4);
    expect_true(state == CH_REACQ && reacq_count == 1, "lock loss in a burst did not enter REACQ");
    wait_cycles(40);

    // A lock count below LOCK_MAX does not hold the path
    finger_lock_req[0] = 1;
    finger_strength[0] = int'(cfg.lock_max) - 1;
    wait_cycles(20);
    expect_true(state == CH_REACQ, "a lock below LOCK_MAX returned to TRACK");
    finger_strength[0] = int'(cfg.lock_max);
    wait_cycles(4);
    expect_true(state == CH_TRACK, "relock did not return to TRACK");
    expect_true(reacq_timeout_count == 0, "reacq timeout before the timeout");

    // Lock loss inside a burst until the timeout, with short locks on the way that do not restart it
    finger_lock_req[0] = 0;
    finger_strength[0] = 0;
    wait_cycles(4);
    expect_true(state == CH_REACQ && reacq_count == 2, "second lock loss did not enter REACQ");
    repeat (2) begin
      wait_cycles(40);
      finger_lock_req[0] = 1;
      finger_strength[0] = 2;
      wait_cycles(20);
      finger_lock_req[0] = 0;
      finger_strength[0] = 0;
    end
    expect_true(state == CH_REACQ && reacq_count == 2, "short locks left REACQ");
    wait_cycles(32 * int'(cfg.reacq_timeout) + 100 - 120);
    expect_true(reacq_timeout_count == 1, $sformatf(
                "reacq timeouts %0d, expected 1", reacq_timeout_count));
    expect_true(last_reacq_timeout_cycle == reacq_symbol_cycle + REACQ_EVENT_DELAY, $sformatf(
                "reacq timeout at %0d, symbol %0d at %0d",
                last_reacq_timeout_cycle,
                cfg.reacq_timeout,
                reacq_symbol_cycle
                ));
    expect_true(state == CH_REACQ, "REACQ left before the burst ended");
    end_burst_checked("truncated");
    expect_true(lock_loss_count == 1, "lock loss counted inside a burst");
  endtask

  // A loss of lock once burst framing shows the burst ending enters no REACQ and counts nothing
  task automatic case_lock_ending();
    int chosen;
    plan_t p;
    int previous;
    int reacqs;
    cfg.acq_levels = LEVEL_W'(1);

    // Lose lock in a burst after its data
    p = single_detection(1, chosen);
    plan_q.push_back(p);
    previous = handoff_count;
    @(negedge clk);
    ctrl.enable <= 1'b1;
    wait_handoff(previous, 20000);
    pulse_burst("start");
    wait_cycles(700);
    finger_lock_req[0] = 1;
    wait_cycles(50);
    @(negedge clk);
    burst_event.ending <= 1'b1;
    wait_cycles(2);
    finger_lock_req[0] = 0;
    wait_cycles(100);
    expect_true(state == CH_TRACK && reacq_count == 0 && lock_loss_count == 0,
                "lock loss after the data left TRACK or was counted");

    // End the burst as usual
    end_burst_checked("complete");
    expect_true(reacq_count == 0 && lock_loss_count == 0, "lock loss counted at the burst end");

    // Lose lock in the next burst before its data has passed
    reacqs = reacq_count;
    p = single_detection(1, chosen);
    plan_q.push_back(p);
    previous = handoff_count;
    wait_handoff(previous, 20000);
    pulse_burst("start");
    wait_cycles(700);
    finger_lock_req[0] = 1;
    wait_cycles(50);
    finger_lock_req[0] = 0;
    wait_cycles(4);
    expect_true(state == CH_REACQ && reacq_count == reacqs + 1,
                "lock loss in the data did not enter REACQ");
    end_burst_checked("truncated");
  endtask

  task automatic case_disable();
    int chosen;
    plan_t p;
    int aborts;
    int runs;
    int previous;
    cfg.acq_levels  = LEVEL_W'(1);
    default_latency = 2000;

    // Disable during a search run
    @(negedge clk);
    ctrl.enable <= 1'b1;
    wait_cycles(300);
    expect_true(acq_busy, "no run in progress to abort");
    aborts = acq_aborts;
    @(negedge clk);
    ctrl.enable <= 1'b0;
    wait_cycles(GUARD_CYCLES + 4);
    expect_true(acq_aborts == aborts + 1, "disable did not abort the run");
    expect_true(state == CH_IDLE, "disable did not reach IDLE");
    runs = acq_log.size();
    wait_cycles(3000);
    expect_true(acq_log.size() == runs, "run issued while disabled");
    foreach (finger_active[f]) expect_true(!finger_active[f], "finger left active after disable");

    // Enable again, then disable while tracking
    default_latency = 300;
    p = single_detection(1, chosen);
    plan_q.push_back(p);
    previous = handoff_count;
    @(negedge clk);
    ctrl.enable <= 1'b1;
    wait_cycles(GUARD_CYCLES);
    expect_true(state == CH_SEARCH, "enable did not enter SEARCH");
    wait_handoff(previous, 20000);
    expect_true(!acq_log[runs].new_round, "first run after enable flagged new_round");
    pulse_burst("start");
    wait_cycles(100);
    @(negedge clk);
    ctrl.enable <= 1'b0;
    wait_cycles(GUARD_CYCLES + 4);
    expect_true(state == CH_IDLE && !tracking, "disable while tracking did not reach IDLE");
    foreach (finger_active[f]) expect_true(!finger_active[f], "finger left active after disable");
  endtask

  // Noise sum that keeps the edge energies within 16 bits
  function automatic longint random_noise(input longint thresh);
    longint top = 60000 * 16 * longint'(cfg.acq_window) * 256 / thresh;
    if (top > 64'hFFFF_FFFF) top = 64'hFFFF_FFFF;
    return 1000 + (longint'($urandom()) * 65536 + longint'($urandom_range(65535))) % (top - 1000);
  endfunction

  task automatic case_detect();
    // Random peak lists around the thresholds of a two-level tree
    cfg.acq_levels = LEVEL_W'(2);
    @(negedge clk);
    ctrl.enable <= 1'b1;
    for (int run = 0; run < 40; run++) begin
      plan_t search, verify;
      longint noise;
      int runs_before = acq_log.size();
      int handoffs_before = handoff_count;
      int false_before = false_alarm_count;
      logic [NUM_PEAKS-1:0] pass1, pass2, sent;
      bit moved;
      int best;
      sent  = '0;
      moved = 1'b0;

      // Change the window and thresholds only while no detection runs, as the shadow set does
      @(negedge clk);
      while (u_dut.u_detect.busy_r) @(negedge clk);
      cfg.acq_window = (OFFSET_W + 1)'(8 * $urandom_range(256, 8));
      cfg.level[0].thresh = THRESH_W'($urandom_range(16'hFFFF, 16'h0100));
      cfg.level[1].thresh = THRESH_W'($urandom_range(16'hFFFF, 16'h0100));
      noise = random_noise(cfg.level[0].thresh);
      search = make_plan(noise, 100, 0);
      for (int i = 0; i < NUM_PEAKS; i++) begin
        search.result.peak[i] = make_peak(
            $urandom_range(
                3
            ) != 0,
            edge_energy(
                cfg.level[0].thresh, noise, $urandom_range(1), $urandom_range(2)
            ),
            $urandom_range(
                int'(cfg.acq_window) - 1
            ),
            $urandom_range(
                15)
        );
        if (search.result.peak[i].energy == 0) search.result.peak[i].energy = 1;
      end
      // Every fourth round puts peaks exactly on the threshold (T = 1.0, noise = E * 16N)
      if (run % 4 == 1) begin
        int energy = $urandom_range(3000, 10);
        cfg.level[0].thresh = THRESH_W'('h0100);
        noise = longint'(energy) * 16 * longint'(cfg.acq_window);
        search.result.noise_sum = NOISE_W'(noise);
        for (int i = 0; i < NUM_PEAKS; i++) begin
          search.result.peak[i].valid  = 1'b1;
          search.result.peak[i].energy = ACQ_CELL_W'(energy + (i % 3) - 1);
        end
      end
      verify = make_plan(random_noise(cfg.level[1].thresh), 100, 0);
      for (int i = 0; i < NUM_PEAKS; i++) begin
        verify.result.peak[i] = make_peak(
            1,
            edge_energy(
                cfg.level[1].thresh, verify.result.noise_sum, $urandom_range(1), $urandom_range(2)
            ),
            $urandom_range(
                int'(cfg.acq_window) - 1
            ),
            $urandom_range(
                15)
        );
      end
      pass1 = expected_pass(search.result, 1, '1);
      plan_q.push_back(search);
      if (pass1 != '0) verify_plan_q.push_back(verify);
      // Wait for the outcome of this round
      while (plan_q.size() > 0 || verify_plan_q.size() > 0) @(posedge clk);
      wait_cycles(200);
      if (pass1 == '0) begin
        for (int k = runs_before; k < acq_log.size(); k++) begin
          expect_true(acq_log[k].mode == ACQ_RUN_SEARCH, $sformatf(
                      "run %0d: no pass, yet a verify run was issued", run));
        end
        wait_cycles(150);
        continue;
      end
      // Every passing candidate is verified at the location of the round
      for (int k = runs_before; k < acq_log.size(); k++) begin
        if (acq_log[k].mode == ACQ_RUN_VERIFY) begin
          sent  = acq_log[k].verify_mask;
          moved = 1'b1;
          for (int i = 0; i < NUM_PEAKS; i++) begin
            if (pass1[i]) moved &= acq_log[k].verify_location[i] == search.result.peak[i].location;
          end
          break;
        end
      end
      expect_true(moved && sent == pass1, $sformatf(
                  "run %0d: verify mask %b, expected %b", run, sent, pass1));
      wait_cycles(400);
      // A dropped candidate fails its verify run and counts as a false alarm
      pass2 = expected_pass(verify.result, 2, sent);
      best  = expected_best(verify.result, 2, sent);
      expect_true(false_alarm_count - false_before == $countones(pass1 & ~pass2), $sformatf(
                  "run %0d: %0d false alarms, expected %0d",
                  run,
                  false_alarm_count - false_before,
                  $countones(
                      pass1 & ~pass2
                  )
                  ));
      if (pass2 == '0) begin
        expect_true(handoff_count == handoffs_before, $sformatf(
                    "run %0d: hand-off without a pass", run));
      end else begin
        wait_handoff(handoffs_before, 2000);
        check_handoff(handoff_result(), best);
        pulse_burst("start");
        end_burst_checked("complete");
      end
    end
  endtask

  // A verify run that a result overtakes is placed again from idle and loads its reference
  task automatic case_reload();
    plan_t p;
    int previous;
    int results;
    longint noise = 1_000_000;
    cfg.acq_levels = LEVEL_W'(3);
    cfg.code_period = CODE_PHASE_W'(path_period);
    cfg.acq_segments = 5'(path_segments);
    cfg.level[0].dwells = ACQ_DWELLS_W'(1);
    cfg.level[1].dwells = ACQ_DWELLS_W'(2);
    cfg.level[2].dwells = ACQ_DWELLS_W'(3);
    p = make_plan(noise, 250, 0);
    for (int i = 0; i < NUM_PEAKS; i++) p.result.peak[i] = make_peak(0, 0, 0, 0);
    p.result.peak[3] = make_peak(1, edge_energy(cfg.level[0].thresh, noise, 1, 5), 30, 6);
    p.result.peak[5] = make_peak(1, edge_energy(cfg.level[0].thresh, noise, 1, 9), 180, 9);
    plan_q.push_back(p);
    p = make_plan(noise, 250, 0);
    p.result.peak[3] = make_peak(1, edge_energy(cfg.level[1].thresh, noise, 1, 5), 31, 6);
    p.result.peak[5] = make_peak(1, edge_energy(cfg.level[1].thresh, noise, 1, 2), 181, 9);
    verify_plan_q.push_back(p);
    p = make_plan(noise, 250, 0);
    p.result.peak[5] = make_peak(1, edge_energy(cfg.level[2].thresh, noise, 1, 2), 180, 9);
    verify_plan_q.push_back(p);

    // Hold ready low behind open runs, so level 2 waits past the next round
    acq_block_open_until = 64'h7FFF_FFFF_FFFF;
    previous = handoff_count;
    @(negedge clk);
    ctrl.enable <= 1'b1;
    wait_state(CH_VERIFY, 20000);
    results = result_log.size();
    while (result_log.size() == results) @(posedge clk);
    $display("[%0d] level 2 overtaken by a round, engine ready again", cyc);
    acq_block_open_until = 0;
    while (acq_timed == 0 && cyc < 100000) @(posedge clk);
    // Level 3 then waits past the end of level 2
    acq_block_open_until = 64'h7FFF_FFFF_FFFF;
    wait_handoff(previous, 40000);
    acq_block_open_until = 0;
    $display("[%0d] %0d commands overtaken, %0d verify runs placed with a start index", cyc,
             acq_stale, acq_timed);
    expect_true(acq_stale == 2, $sformatf("%0d overtaken commands, expected 2", acq_stale));
    expect_true(acq_timed == 2, $sformatf("%0d placed verify runs, expected 2", acq_timed));
    expect_true(false_alarm_count == 1, $sformatf("false alarms %0d, expected 1", false_alarm_count
                ));
    check_handoff(handoff_result(), 5);
    pulse_burst("start");
    end_burst_checked("complete");
  endtask

  // Triggered mode stops the stream and places every level on the candidates' code phase
  task automatic case_triggered();
    plan_t p;
    int previous;
    int moves = 0;
    longint first_verify = -1;
    longint noise = 1_000_000;
    cfg.triggered = 1'b1;
    cfg.acq_levels = LEVEL_W'(3);
    cfg.level[0].dwells = ACQ_DWELLS_W'(1);
    cfg.level[1].dwells = ACQ_DWELLS_W'(1);
    cfg.level[2].dwells = ACQ_DWELLS_W'(1);
    plan_q.push_back(make_plan(noise, 250, 0));
    p = make_plan(noise, 250, 0);
    for (int i = 0; i < NUM_PEAKS; i++) p.result.peak[i] = make_peak(0, 0, 0, 0);
    p.result.peak[1] = make_peak(1, edge_energy(cfg.level[0].thresh, noise, 1, 5), 200, 2);
    p.result.peak[4] = make_peak(1, edge_energy(cfg.level[0].thresh, noise, 1, 5), 20, 7);
    plan_q.push_back(p);
    p = make_plan(noise, 250, 0);
    for (int i = 0; i < NUM_PEAKS; i++) p.result.peak[i] = make_peak(0, 0, 0, 0);
    p.result.peak[1] = make_peak(1, edge_energy(cfg.level[1].thresh, noise, 1, 5), 201, 2);
    p.result.peak[4] = make_peak(1, edge_energy(cfg.level[1].thresh, noise, 1, 5), 21, 7);
    verify_plan_q.push_back(p);
    p = make_plan(noise, 250, 0);
    for (int i = 0; i < NUM_PEAKS; i++) p.result.peak[i] = make_peak(0, 0, 0, 0);
    p.result.peak[4] = make_peak(1, edge_energy(cfg.level[2].thresh, noise, 1, 5), 22, 7);
    verify_plan_q.push_back(p);
    previous = handoff_count;
    @(negedge clk);
    ctrl.enable <= 1'b1;
    wait_handoff(previous, 80000);
    expect_true(acq_log.size() == 3, $sformatf("%0d runs, expected 3", acq_log.size()));
    expect_true(acq_aborts >= 1, "the triggered stream was not aborted for verification");
    if (acq_log.size() == 3) begin
      first_verify = acq_log_cycle[1];
      expect_true(acq_log[0].mode == ACQ_RUN_SEARCH && acq_log[0].stream && !acq_log[0].new_round,
                  "run 0: one triggered stream");
      expect_true(
          acq_log[1].mode == ACQ_RUN_VERIFY && acq_log[1].timed &&
                  acq_log[1].verify_mask == 8'b0001_0010 &&
                  acq_log[1].verify_location[1].offset == 200 &&
                  acq_log[1].verify_location[4].offset == 20,
          $sformatf(
          "run 1: level 2 at %0d and %0d, mask %b, timed %0d",
          acq_log[1].verify_location[1].offset,
          acq_log[1].verify_location[4].offset,
          acq_log[1].verify_mask,
          acq_log[1].timed
          ));
      expect_true(
          acq_log[2].mode == ACQ_RUN_VERIFY && acq_log[2].timed &&
                  acq_log[2].verify_mask == 8'b0001_0010 &&
                  acq_log[2].verify_location[1].offset == 201 &&
                  acq_log[2].verify_location[4].offset == 21,
          $sformatf(
          "run 2: level 3 at %0d and %0d, mask %b, timed %0d",
          acq_log[2].verify_location[1].offset,
          acq_log[2].verify_location[4].offset,
          acq_log[2].verify_mask,
          acq_log[2].timed
          ));
    end
    // Count the one-chip moves of the acquisition generator ahead of each placement
    foreach (gen_log[i]) begin
      if (gen_log[i].op == GEN_SLEW && gen_log[i].gen == GEN_W'(GEN_ACQ) &&
          gen_log[i].slew == (CODE_PHASE_W + 1)'(1) && first_verify >= 0 &&
          gen_log_cycle[i] < acq_log_cycle[2])
        moves++;
    end
    expect_true(moves == 2, $sformatf("%0d one-chip moves before the two placements", moves));
    check_handoff(handoff_result(), 4);
    pulse_burst("start");
    end_burst_checked("complete");
  endtask

  // Path list of a path-mode run, strongest first
  // Symbols of one path dwell: one in every segment, at most the N/(2 SF) that are new in each
  // dwell, when SF is 4 to 64 and divides N/2, and one otherwise
  function automatic int dwell_symbols();
    int half = int'(cfg.acq_window) / 2;
    int sf = int'(cfg.sf);
    if ((sf == 4 || sf == 8 || sf == 16 || sf == 32 || sf == 64) && half % sf == 0)
      return (half / sf < int'(cfg.acq_segments)) ? half / sf : int'(cfg.acq_segments);
    return 1;
  endfunction

  // Dwells of a path run: the fewest powers of two that correlate at least 1,024 chips (2,048
  // with a symbol in every segment), at most 32 and at most 8,192 samples of dwells. A run in
  // REACQ needs an eighth of those chips.
  function automatic int path_symbols(input bit reacq = 0);
    longint length = longint'(cfg.sf) < longint'(span_of(
        cfg
    )) ? longint'(cfg.sf) : longint'(span_of(
        cfg
    ));
    longint want = 1024;
    int symbols = 1;
    if ((cfg.sf == 4 || cfg.sf == 8 || cfg.sf == 16 || cfg.sf == 32 || cfg.sf == 64) &&
        (int'(cfg.acq_window) / 2) % int'(cfg.sf) == 0) begin
      length = longint'(cfg.sf) * longint'(dwell_symbols());
      want   = 2048;
    end
    if (reacq) want = want / 8;
    while (symbols < 32 && length * symbols < want && 2 * symbols * longint'(cfg.acq_window) <= 8192)
    symbols *= 2;
    return symbols;
  endfunction

  // Path threshold for that many distinct symbols, from the tables of the channel control guide,
  // taking the power of two at or below
  function automatic longint path_thresh_of(input int symbols);
    longint scale;
    bit slots = (cfg.sf == 4 || cfg.sf == 8 || cfg.sf == 16 || cfg.sf == 32 || cfg.sf == 64) &&
        (int'(cfg.acq_window) / 2) % int'(cfg.sf) == 0;
    if (symbols >= 512) scale = slots ? 9317 : 8281;
    else if (symbols >= 256) scale = slots ? 10203 : 9069;
    else if (symbols >= 128) scale = slots ? 11542 : 10259;
    else if (symbols >= 64) scale = slots ? 13605 : 12093;
    else if (symbols >= 32) scale = slots ? 16868 : 14993;
    else if (symbols >= 16) scale = slots ? 22176 : 19712;
    else if (symbols >= 8) scale = slots ? 31090 : 27635;
    else if (symbols >= 4) scale = slots ? 46490 : 41324;
    else return longint'(cfg.path_thresh);
    return (longint'(cfg.path_thresh) * scale + 65535) >> 16;
  endfunction

  // Distinct symbols of a path run
  function automatic int run_symbols(input bit reacq = 0);
    return path_symbols(reacq) * dwell_symbols();
  endfunction

  // A path run plan with no path in it
  function automatic plan_t empty_path_plan(input longint noise, input int latency);
    plan_t p;
    p = make_plan(noise, latency, 0);
    p.on_paths = 1;
    for (int i = 0; i < NUM_PEAKS; i++) begin
      p.path_valid[i]  = 0;
      p.path_delay[i]  = 0;
      p.result.peak[i] = make_peak(0, 0, 0, 0);
    end
    return p;
  endfunction

  // A path run with one peak just below its threshold
  function automatic plan_t path_plan_below(input int delay, input int latency);
    plan_t  p;
    longint noise = 1_000_000;
    p = empty_path_plan(noise, latency);
    p.path_valid[0] = 1;
    p.path_delay[0] = 2 * delay;
    p.result.peak[0] = make_peak(1, edge_energy(path_thresh_of(run_symbols()), noise, 0, 0), 0, 0);
    return p;
  endfunction

  function automatic plan_t path_plan(input int delays[], input int latency);
    plan_t  p;
    longint noise = 1_000_000;
    p = empty_path_plan(noise, latency);
    for (int i = 0; i < delays.size() && i < NUM_PEAKS; i++) begin
      p.path_valid[i] = 1;
      p.path_delay[i] = 2 * delays[i];
      p.result.peak[i] =
          make_peak(1, edge_energy(path_thresh_of(run_symbols()), noise, 1, 3 - i / 3), 0, 0);
    end
    return p;
  endfunction

  // A path run with paths at delays in half chips
  function automatic plan_t path_plan_half(input int half_delays[], input int latency);
    plan_t p;
    p = path_plan(half_delays, latency);
    foreach (half_delays[i]) if (i < NUM_PEAKS) p.path_delay[i] = half_delays[i];
    return p;
  endfunction

  // Wait for an assignment of a finger other than at the hand-off
  task automatic wait_assign(input int log_from, input longint limit, output int finger,
                             output int entry);
    longint start = cyc;
    finger = -1;
    entry  = -1;
    while (finger < 0 && cyc - start < limit) begin
      @(posedge clk);
      for (int i = log_from; i < finger_log.size(); i++) begin
        if (finger_log[i].cmd.assign_valid) begin
          finger = int'(finger_log[i].cmd.finger);
          entry  = i;
          break;
        end
      end
    end
  endtask

  // The new finger must start on the path, with the main finger's symbol frame
  task automatic check_path_finger(input int f, input int entry, input int delay);
    longint start = longint'(finger_log[entry].cmd.start_index);
    longint want;
    expect_true(finger_log[entry].cmd.nco_freq == FREQ_W'(32'h8000_0000 + finger_freq[main_finger]),
                $sformatf(
                "finger %0d starts at NCO word %h, not the main finger's %h",
                f,
                finger_log[entry].cmd.nco_freq,
                32'h8000_0000 + finger_freq[main_finger]
                ));
    wait_cycles(int'(((start - longint'(index)) & INDEX_MASK)) + 8);
    expect_true(finger_first[f] >= 0, $sformatf("finger %0d took no chip", f));
    want = index_diff(first_chip_index[f], main_start) / 2 - delay;
    expect_true((index_diff(first_chip_index[f], main_start) & 1) == 0, $sformatf(
                "finger %0d starts off the chip grid", f));
    expect_true(first_chip_count[f] == want, $sformatf(
                "finger %0d starts at chip %0d of the frame, expected %0d (path %0d)",
                f,
                first_chip_count[f],
                want,
                delay
                ));
    expect_true(
        longint'(first_chip_phase[f]) ==
                (((main_phase + want) % longint'(cfg.code_period)) + longint'(cfg.code_period)) % longint'(cfg.code_period),
        $sformatf("finger %0d code phase %0d", f, first_chip_phase[f]));
  endtask

  int path_period = 1023;
  int path_sf = 16;
  int path_segments = 16;
  int path_acq_window = 256;

  // Settings of the path-search cases
  task automatic configure_paths();
    cfg.acq_levels = LEVEL_W'(1);
    cfg.path_window = 6'd8;
    cfg.reacq_window = 6'd8;
    cfg.code_period = CODE_PHASE_W'(path_period);
    cfg.sf = SF_W'(path_sf);
    cfg.acq_segments = 5'(path_segments);
    cfg.acq_window = (OFFSET_W + 1)'(path_acq_window);
    cfg.reacq_timeout = 16'd1000;
  endtask

  task automatic case_paths();
    int chosen, finger, entry, log_from, previous;
    int path_wait, pair_wait, far, folded;
    plan_t p;
    configure_paths();
    // Pick a path outside the window once its delay is folded into -P/2 .. P/2
    far = 40;
    do begin
      folded = far % path_period;
      if (2 * folded > path_period) folded -= path_period;
      if (folded > 8 || folded < -8) break;
      far--;
    end while (far > 9);
    $display("[%0d] path outside the window at %0d chips, %0d after folding", cyc, far, folded);

    // A path run waits for a symbol boundary, up to two symbols ahead
    path_wait = 8000 + 4 * path_sf;
    pair_wait = 3000 + 4 * path_sf;
    p = single_detection(1, chosen);
    plan_q.push_back(p);
    previous = handoff_count;
    @(negedge clk);
    ctrl.enable <= 1'b1;
    wait_handoff(previous, 20000);
    foreach (finger_log[i])
      if (finger_log[i].cmd.assign_valid) main_start = longint'(finger_log[i].cmd.start_index);
    foreach (gen_log[i]) if (gen_log[i].op == GEN_JUMP) main_phase = longint'(gen_log[i].phase);
    pulse_burst("start");
    finger_lock_req[0] = 1;
    finger_strength[0] = 100;

    // A path just below the threshold of the run's symbols is refused
    log_from = finger_log.size();
    path_plan_q.push_back(path_plan_below(5, 200));
    wait_assign(log_from, path_wait, finger, entry);
    expect_true(finger < 0, $sformatf("path below the threshold went to finger %0d", finger));
    $display("[%0d] path runs of %0d dwells, %0d symbols, threshold %0h for %0h", cyc,
             path_symbols(), run_symbols(), path_thresh_of(run_symbols()), cfg.path_thresh);

    // Paths 1.5 chips either side of the main path, where its side lobes lie, are refused while
    // the run shows the main path's cell as strong
    log_from = finger_log.size();
    path_plan_q.push_back(path_plan_half('{0, 3, -3}, 200));
    wait_assign(log_from, path_wait, finger, entry);
    expect_true(finger < 0, $sformatf("side lobe of the main path went to finger %0d", finger));

    // The main path itself, a path one chip off and one outside the window are refused
    log_from = finger_log.size();
    path_plan_q.push_back(path_plan('{0, 5, 1, far, -7}, 200));
    wait_assign(log_from, path_wait, finger, entry);
    expect_true(finger == 1, $sformatf("first path went to finger %0d, expected 1", finger));
    if (finger == 1) check_path_finger(1, entry, 5);
    finger_lock_req[1] = 1;
    finger_strength[1] = 60;

    log_from = finger_log.size();
    path_plan_q.push_back(path_plan('{0, 5, 1, far, -7}, 200));
    wait_assign(log_from, path_wait, finger, entry);
    expect_true(finger == 2, $sformatf("second path went to finger %0d, expected 2", finger));
    if (finger == 2) check_path_finger(2, entry, -7);
    finger_lock_req[2] = 1;
    finger_strength[2] = 80;

    log_from = finger_log.size();
    path_plan_q.push_back(path_plan('{3}, 200));
    wait_assign(log_from, path_wait, finger, entry);
    expect_true(finger == 3, $sformatf("third path went to finger %0d, expected 3", finger));
    if (finger == 3) check_path_finger(3, entry, 3);
    finger_lock_req[3] = 1;
    finger_strength[3] = 20;

    // No free finger: nothing is assigned
    log_from = finger_log.size();
    path_plan_q.push_back(path_plan('{-3}, 200));
    wait_assign(log_from, pair_wait, finger, entry);
    expect_true(finger < 0, "a path was assigned with every finger in use");

    // Finger 3 drifts onto finger 1's path: the weaker one goes
    log_from = finger_log.size();
    finger_bias[3] = 4;
    wait_cycles(pair_wait);
    for (int i = log_from; i < finger_log.size(); i++) begin
      expect_true(finger_log[i].cmd.release_valid && finger_log[i].cmd.finger == 3, $sformatf(
                  "finger command %p after the drift", finger_log[i].cmd));
    end
    expect_true(finger_log.size() == log_from + 1,
                "the weaker of two close fingers was not released once");
    expect_true(main_finger == 0, "main finger changed without a release");

    // The main finger drifts onto finger 2's path and is the weaker: finger 2 takes over
    log_from = finger_log.size();
    begin
      int discards = 0;
      int carrier_from = carrier_log.size();
      finger_bias[0] = -14;
      finger_strength[0] = 5;
      wait_cycles(pair_wait);
      expect_true(
          finger_log.size() == log_from + 1 && finger_log[log_from].cmd.release_valid &&
                  finger_log[log_from].cmd.finger == 0,
          "main finger not released");
      expect_true(main_finger == 2, $sformatf(
                  "main finger %0d after its release, expected 2", main_finger));
      for (int i = carrier_from; i < carrier_log.size(); i++)
      discards += carrier_log[i].cmd.discard;
      expect_true(discards == 1, $sformatf("%0d carrier discards at the main change", discards));
    end

    // Every finger loses lock in the burst: REACQ takes a path within reacq_window of the main one
    finger_bias[0] = 0;
    foreach (finger_lock_req[f]) finger_lock_req[f] = 0;
    wait_cycles(6);
    expect_true(state == CH_REACQ, "no REACQ after the lock loss");

    // REACQ refuses a path on the main finger's own chip
    log_from = finger_log.size();
    path_plan_q.push_back(path_plan('{-7}, 200));
    wait_assign(log_from, path_wait, finger, entry);
    expect_true(finger < 0, $sformatf("REACQ gave the main finger's own path to finger %0d", finger
                ));

    // The run shows no cell of the main finger's own, so the new finger takes the main role at its
    // first chip and the old main finger is released
    log_from = finger_log.size();
    begin
      int discards = 0;
      int carrier_from = carrier_log.size();
      path_plan_q.push_back(path_plan('{-6}, 200));
      wait_assign(log_from, path_wait, finger, entry);
      expect_true(finger == 0, $sformatf("REACQ path went to finger %0d, expected 0", finger));
      if (finger == 0) check_path_finger(0, entry, -6);
      expect_true(state == CH_REACQ, "left REACQ before a finger locked");
      finger_lock_req[0] = 1;
      finger_strength[0] = 90;
      wait_cycles(4);
      expect_true(state == CH_TRACK, "no return to TRACK after the new finger locked");
      wait_cycles(pair_wait);
      expect_true(
          finger_log.size() == log_from + 2 && finger_log[log_from + 1].cmd.release_valid &&
                  finger_log[log_from + 1].cmd.finger == 2,
          "old main finger not released once after the reacquisition");
      expect_true(main_finger == 0, $sformatf("main finger %0d, expected 0", main_finger));
      for (int i = carrier_from; i < carrier_log.size(); i++)
      discards += carrier_log[i].cmd.discard;
      expect_true(discards == 1, $sformatf(
                  "%0d carrier discards at the second main change", discards));
    end

    // Fill every finger, then lose lock: REACQ takes back the highest finger that is not the main one
    finger_strength[2] = 30;
    log_from = finger_log.size();
    path_plan_q.push_back(path_plan('{-2}, 200));
    wait_assign(log_from, path_wait, finger, entry);
    expect_true(finger == 2, $sformatf("refill went to finger %0d, expected 2", finger));
    finger_lock_req[2] = 1;
    log_from = finger_log.size();
    path_plan_q.push_back(path_plan('{1}, 200));
    wait_assign(log_from, path_wait, finger, entry);
    expect_true(finger == 3, $sformatf("refill went to finger %0d, expected 3", finger));
    finger_lock_req[3] = 1;
    finger_strength[3] = 40;
    wait_cycles(200);
    foreach (finger_lock_req[f]) finger_lock_req[f] = 0;
    wait_cycles(6);
    expect_true(state == CH_REACQ, "no REACQ after the second lock loss");
    log_from = finger_log.size();
    path_plan_q.push_back(path_plan('{-1}, 200));
    wait_assign(log_from, path_wait, finger, entry);
    expect_true(finger == 3, $sformatf(
                "REACQ with every finger in use took finger %0d, expected 3", finger));
    expect_true(
        entry > log_from && finger_log[entry-1].cmd.release_valid && finger_log[entry-1].cmd.finger == 3,
        "finger 3 not released before it was taken back");
    if (finger == 3) check_path_finger(3, entry, -1);
    $display(
        "[%0d] %0d of %0d path runs placed with a jump, %0d preamble runs, first run at most %0d samples after a hand-off",
        cyc, path_jumps, path_aim_checks, preamble_runs, first_start_worst);
    if (longint'(cfg.code_period) >= longint'(span_of(cfg)) - 1)
      expect_true(preamble_runs > 0, "no preamble run after a hand-off");
    else expect_true(preamble_runs == 0, "preamble run with the code repeating in the reference");
    if (first_start_bound > 0) expect_true(path_jumps > 0, "no path run placed with a jump");
    if (sym_phase_rate > 0) begin
      $display("[%0d] %0d symbol phase commands, %0d between a path copy and its run", cyc,
               sym_phase_count, sym_phase_hits);
      expect_true(sym_phase_hits > 0, "no symbol phase command fell between a copy and its run");
    end
    if (sym_phase_late) begin
      $display("[%0d] %0d symbol phase commands in the cycle before a path run was presented", cyc,
               sym_phase_late_count);
      expect_true(sym_phase_late_count > 0, "no symbol phase command in the cycle before a run");
    end
    end_burst_checked("complete");
  endtask

  // A preamble run with a path 6 chips behind the main one, each peak a margin over path_thresh
  function automatic plan_t preamble_pair(input int path_margin, input int main_margin);
    plan_t  p;
    longint noise = 1_000_000;
    int     first = path_margin > main_margin ? 0 : 1;
    p = empty_path_plan(noise, 200);
    p.exact = 1;
    p.path_valid[first] = 1;
    p.path_delay[first] = 12;
    p.result.peak[first] =
        make_peak(1, edge_energy(longint'(cfg.path_thresh), noise, 1, path_margin), 0, 0);
    p.path_valid[1-first] = 1;
    p.path_delay[1-first] = 0;
    p.result.peak[1-first] =
        make_peak(1, edge_energy(longint'(cfg.path_thresh), noise, 1, main_margin), 0, 0);
    return p;
  endfunction

  // A path that a finger sits on the flank of is taken, because the run shows no stronger cell
  // at the finger
  task automatic case_flank();
    int chosen, finger, entry, log_from, previous;
    int path_wait;
    plan_t p;
    configure_paths();
    path_wait = 8000 + 4 * path_sf;
    p = single_detection(1, chosen);
    plan_q.push_back(p);
    previous = handoff_count;
    @(negedge clk);
    ctrl.enable <= 1'b1;
    wait_handoff(previous, 20000);
    foreach (finger_log[i])
      if (finger_log[i].cmd.assign_valid) main_start = longint'(finger_log[i].cmd.start_index);
    foreach (gen_log[i]) if (gen_log[i].op == GEN_JUMP) main_phase = longint'(gen_log[i].phase);
    pulse_burst("start");
    finger_lock_req[0] = 1;
    finger_strength[0] = 100;

    // Let the first run go by
    log_from = finger_log.size();
    path_plan_q.push_back(path_plan_below(5, 200));
    wait_assign(log_from, path_wait, finger, entry);
    expect_true(finger < 0, $sformatf("path below the threshold went to finger %0d", finger));

    // A path one chip off is the main finger's own
    log_from = finger_log.size();
    path_plan_q.push_back(path_plan_half('{2, -2}, 200));
    wait_assign(log_from, path_wait, finger, entry);
    expect_true(finger < 0, $sformatf("path one chip off went to finger %0d", finger));

    // A path 1.5 chips off with only its own side lobe near the main finger is taken
    log_from = finger_log.size();
    p = path_plan_half('{-3, 0}, 200);
    p.result.peak[1].energy = p.result.peak[0].energy >> 4;
    path_plan_q.push_back(p);
    wait_assign(log_from, path_wait, finger, entry);
    expect_true(finger == 1, $sformatf("path on the main finger's flank went to finger %0d", finger
                ));
    expect_true(main_finger == 0, $sformatf("main finger %0d, expected 0", main_finger));
  endtask

  // Hand off, start the burst and give the preamble run its plan
  task automatic main_move_handoff(input plan_t pre);
    int chosen, previous;
    previous = handoff_count;
    plan_q.push_back(single_detection(1, chosen));
    path_plan_q.push_back(pre);
    wait_handoff(previous, 40000);
    foreach (finger_log[i])
      if (finger_log[i].cmd.assign_valid) main_start = longint'(finger_log[i].cmd.start_index);
    foreach (gen_log[i]) if (gen_log[i].op == GEN_JUMP) main_phase = longint'(gen_log[i].phase);
    pulse_burst("start");
    finger_lock_req[0] = 1;
    finger_strength[0] = 100;
  endtask

  // Count carrier discards from a point of the carrier log on
  function automatic int discards_since(input int carrier_from);
    int discards = 0;
    for (int i = carrier_from; i < carrier_log.size(); i++) discards += carrier_log[i].cmd.discard;
    return discards;
  endfunction

  // The main role goes to a stronger path of the preamble run while the unique word is searched
  task automatic case_main_move();
    int finger, entry, log_from, carrier_from;
    longint moved_at;
    configure_paths();
    @(negedge clk);
    ctrl.enable <= 1'b1;

    $display("[%0d] stronger path in the preamble run, unique word still searched", cyc);
    log_from = finger_log.size();
    main_move_handoff(preamble_pair(40, 20));
    wait_assign(log_from + 1, 20000, finger, entry);
    expect_true(finger == 1, $sformatf("stronger path went to finger %0d, expected 1", finger));
    expect_true(main_finger == 0, "main finger moved before the new finger was assigned");
    finger_lock_req[1] = 1;
    finger_strength[1] = 100;
    carrier_from = carrier_log.size();
    if (finger == 1) check_path_finger(1, entry, 6);
    moved_at = -1;
    foreach (main_log[i])
      if (main_log_cycle[i] > finger_log[entry].cycle) moved_at = main_log_cycle[i];
    expect_true(main_finger == 1, $sformatf(
                "main finger %0d at the new finger's first chip, expected 1", main_finger));
    expect_true(moved_at >= finger_first[1] && moved_at <= finger_first[1] + 4, $sformatf(
                "main finger moved at cycle %0d, the new finger's first chip at %0d",
                moved_at,
                finger_first[1]
                ));
    expect_true(discards_since(carrier_from) == 1, $sformatf(
                "%0d carrier discards at the move", discards_since(carrier_from)));
    pulse_burst("uw_found");
    end_burst_checked("complete");

    $display("[%0d] weaker path in the preamble run", cyc);
    log_from = finger_log.size();
    main_move_handoff(preamble_pair(20, 40));
    wait_assign(log_from + 1, 20000, finger, entry);
    expect_true(finger == 1, $sformatf("weaker path went to finger %0d, expected 1", finger));
    finger_lock_req[1] = 1;
    carrier_from = carrier_log.size();
    if (finger == 1) check_path_finger(1, entry, 6);
    wait_cycles(20);
    expect_true(main_finger == 0, $sformatf("main finger %0d moved to a weaker path", main_finger));
    expect_true(discards_since(carrier_from) == 0, "carrier discard without a move");
    end_burst_checked("uw_miss");

    $display("[%0d] stronger path, unique word found before its first chip", cyc);
    log_from = finger_log.size();
    main_move_handoff(preamble_pair(40, 20));
    wait_assign(log_from + 1, 20000, finger, entry);
    expect_true(finger == 1, $sformatf("stronger path went to finger %0d, expected 1", finger));
    pulse_burst("uw_found");
    finger_lock_req[1] = 1;
    carrier_from = carrier_log.size();
    if (finger == 1) check_path_finger(1, entry, 6);
    wait_cycles(20);
    expect_true(main_finger == 0, $sformatf(
                "main finger %0d moved after the unique word", main_finger));
    expect_true(discards_since(carrier_from) == 0, "carrier discard after the unique word");
    end_burst_checked("complete");
    expect_true(preamble_runs == 3, $sformatf("%0d preamble runs for 3 hand-offs", preamble_runs));
  endtask

  // Cycle and carrier word of the last preamble run result, and the set the check gives after it
  // The weights take longer than either fraction
  localparam int CHECK_CYCLES = 26;
  longint whole_result_cycle = -1;
  longint whole_result_word = -1;

  // Carrier word at the middle sample of the last preamble run's centre cell
  longint middle_index = -1;
  longint middle_word = -1;

  // Take the word in the cycle in which the index reaches that sample
  always @(posedge clk) begin
    if (middle_index >= 0 && index != drift_index && index_diff(
            longint'(index), middle_index
        ) == 0) begin
      middle_word <= longint'(carrier_word);
    end
  end

  // Highest set bit of a value, 0 for 0
  function automatic int top_bit(input longint value);
    int top = 0;
    for (int i = 0; i < 63; i++) if (value[i]) top = i;
    return top;
  endfunction

  // Carrier word that the check should set, or -1 for none, and whether the FLL restarts with it
  // Every preamble run of a periodic search with N below 2P is checked. The centre cell, the
  // strongest cell where it lies more than two offsets from it, and the word in usable at the run's
  // result (for a hand-off cell that the centre cell has not outgrown) are averaged, each weighed
  // by its energy times the other result's noise sum with both sums cut to 16 bits, the hand-off's
  // at a quarter. The move is
  // set when the FLL is not running, or when the centre cell has grown and the move exceeds half
  // a bin, and then the FLL restarts. The word is kept within -8.5 to +7.5 bins of the centre.
  function automatic longint carrier_check_word(
      input longint cell_word, input longint result_word, input longint handoff_energy,
      input longint handoff_noise, input longint run_noise, input peak_t centre,
      input peak_t strongest, input bit running, output bit restart);
    longint half_bin = 64'sh10_0000;
    longint base = longint'(cfg.search_centre) - half_bin;
    longint noise_shift, total_shift, handoff_scaled, run_scaled;
    longint weight_centre, weight_handoff, weight_strongest, total, divisor;
    longint share_centre, share_strongest, distance, delta, move, place;
    longint estimate[2];
    peak_t cells[2];
    bit grown, far, usable;
    restart = 0;
    if (!centre.valid) return -1;
    if (cfg.triggered || longint'(cfg.acq_window) >= 2 * longint'(cfg.code_period)) return -1;
    distance = longint'(strongest.location.offset) - longint'(centre.location.offset);
    if (distance < 0) distance = -distance;
    usable = strongest.valid && !strongest.flat && distance > 2;
    if (centre.flat && !usable) return -1;

    noise_shift = top_bit(handoff_noise | run_noise) - 15;
    if (noise_shift < 0) noise_shift = 0;
    handoff_scaled = handoff_noise >> noise_shift;
    run_scaled = run_noise >> noise_shift;
    weight_centre = centre.flat ? 0 : longint'(centre.energy) * handoff_scaled;
    weight_handoff = handoff_energy * run_scaled;
    weight_strongest = usable ? longint'(strongest.energy) * handoff_scaled : 0;
    grown = weight_centre > 2 * weight_handoff;
    total = weight_centre + weight_strongest + (grown ? 0 : weight_handoff / 4);
    total_shift = top_bit(total) - 15;
    if (total_shift < 0) total_shift = 0;
    divisor = total >> total_shift;
    if (divisor == 0) begin
      share_centre = 0;
      share_strongest = 0;
    end else begin
      share_centre = ((weight_centre >> total_shift) * 256) / divisor;
      share_strongest = ((weight_strongest >> total_shift) * 256) / divisor;
    end

    cells[0] = centre;
    cells[1] = strongest;
    delta = 0;
    foreach (cells[i]) begin
      longint bin = longint'(cells[i].location.bin);
      if (bin >= 8) bin -= 16;
      estimate[i] = (cell_word - result_word + bin * 64'h20_0000 +
                     carrier_fraction(cells[i]) * 64'h4000) & 64'h1FF_FFFF;
      if (estimate[i] >= 64'h100_0000) estimate[i] -= 64'h200_0000;
      estimate[i] = estimate[i] >>> 9;
    end
    delta = share_centre * estimate[0] + share_strongest * estimate[1];
    move  = delta * 2;
    far   = move > half_bin || move < -half_bin;
    place = (result_word + move - base) & 64'h1FF_FFFF;
    if (place >= 64'h100_0000) place -= 64'h200_0000;
    restart = grown && far;
    if (running && !(grown && far)) return -1;
    return (base + place) & 64'hFFFF_FFFF;
  endfunction

  // Draw the centre cell of burst n, grown past twice the hand-off's cell or not against the
  // noise sums of the two results
  function automatic peak_t carrier_check_cell(input int n, input longint handoff_energy,
                                               input longint handoff_noise, input longint run_noise,
                                               input bit grow);
    peak_t  centre;
    longint energy;
    if (grow) energy = handoff_energy * run_noise * longint'($urandom_range(80, 21)) / 10;
    else energy = handoff_energy * run_noise * longint'($urandom_range(19, 3)) / 10;
    energy /= handoff_noise;
    if (energy > 65535) energy = 65535;
    if (energy < 1) energy = 1;
    centre =
        make_peak(1, int'(energy), path_acq_window / 2 + $urandom_range(2) - 1, $urandom_range(15));
    if (n == 0) centre.location.bin = BIN_W'(7);
    if (n == 1) centre.location.bin = BIN_W'(9);
    if (n == 2) begin
      centre.location.bin = '0;
      centre.energy_below = centre.energy / 2;
      centre.energy_above = centre.energy / 2;
    end
    if (n == 3 || n == 13) centre.flat = 1'b1;
    // Place bursts 5 and 6 just inside and just outside half a bin from the word
    if (n == 5) begin
      centre.location.bin = '0;
      centre.energy_below = '0;
      centre.energy_above = centre.energy;
    end
    if (n == 6) begin
      centre.location.bin = BIN_W'(1);
      centre.energy_below = ACQ_CELL_W'(longint'(centre.energy) * 15 / 16);
      centre.energy_above = '0;
    end
    return centre;
  endfunction

  // Draw the strongest cell of burst n: the centre cell itself, a flat cell, a cell next to it or
  // a stronger path further off
  function automatic peak_t carrier_check_strongest(input int n, input peak_t centre);
    peak_t  strongest;
    longint energy;
    int     offset;
    if (n % 4 == 0 || n == 5 || n == 6) return centre;
    energy = longint'(centre.energy) * longint'($urandom_range(60, 10)) / 10;
    if (energy > 65535) energy = 65535;
    offset = (n % 4 == 3) ? int'(centre.location.offset) + 2 :
        path_acq_window / 2 + ($urandom_range(1) != 0 ? 1 : -1) *
        int'($urandom_range(path_acq_window / 2 - 1, 4));
    strongest = make_peak(1, int'(energy), offset, $urandom_range(15));
    if (n == 9) strongest.flat = 1'b1;
    return strongest;
  endfunction

  // Hand off, give the preamble run a centre cell and check the carrier commands that follow
  // Returns 1 when a word was due.
  task automatic carrier_check_burst(input int n, input bit grow, input bit uw_first,
                                     output bit due);
    int chosen, previous, carrier_from;
    longint handoff_word = -1;
    longint handoff_energy;
    longint handoff_noise;
    longint run_noise;
    longint want;
    longint set_word = -1;
    longint set_cycle = -1;
    int check_cycles;
    int sets = 0;
    bit fll_with_set = 0;
    int runs = preamble_runs;
    plan_t detection;
    plan_t pre;
    peak_t centre;
    peak_t strongest;
    bit restart;
    string run_kind;
    string notes;
    detection = single_detection(1, chosen);
    handoff_energy = longint'(detection.result.peak[chosen].energy);
    handoff_noise = longint'(detection.result.noise_sum);
    // Give the run a noise sum of a quarter to twice the hand-off's, as the coarser path scale and
    // the dwells of a round make them differ
    run_noise = handoff_noise * longint'($urandom_range(32, 4)) / 16;
    centre = carrier_check_cell(n, handoff_energy, handoff_noise, run_noise, grow);
    strongest = carrier_check_strongest(n, centre);
    // Leave the FLL running at the check in every third burst, and in bursts 5 and 6
    fll_running = carrier_fll_dumps != 0 && (n % 3 == 1 || n == 5 || n == 6);
    pre = empty_path_plan(run_noise, 200);
    pre.exact = 1;
    pre.result.centre = centre;
    pre.result.strongest = strongest;
    previous = handoff_count;
    plan_q.push_back(detection);
    path_plan_q.push_back(pre);
    wait_handoff(previous, 40000);
    foreach (carrier_log[i])
      if (carrier_log[i].cmd.set_valid) handoff_word = carrier_log[i].cmd.set_freq;
    carrier_from = carrier_log.size();
    pulse_burst("start");
    finger_lock_req[0] = 1;
    finger_strength[0] = 100;
    if (uw_first) pulse_burst("uw_found");
    while (path_plan_q.size() > 0 && cyc - last_handoff_cycle < 40000) @(posedge clk);
    expect_true(preamble_runs == runs + 1, "no preamble run took the centre cell");
    wait_cycles(300);
    for (int i = carrier_from; i < carrier_log.size(); i++) begin
      if (carrier_log[i].cmd.set_valid) begin
        sets++;
        set_word = longint'(carrier_log[i].cmd.set_freq);
        set_cycle = carrier_log[i].cycle;
        fll_with_set = carrier_log[i].cmd.fll_start;
      end
    end
    expect_true(middle_word >= 0, "no carrier word at the middle sample of the centre cell");
    want = carrier_check_word(
        middle_word,
        whole_result_word,
        handoff_energy,
        handoff_noise,
        run_noise,
        centre,
        strongest,
        fll_running,
        restart
    );
    check_cycles = CHECK_CYCLES;
    due = want >= 0;
    if (uw_first) want = -1;
    run_kind = preamble_exact ? "from finger 0's first chip" : "moved on";
    notes = centre.flat ? " flat" : "";
    if (uw_first) notes = {notes, " after the unique word"};
    $display(
        "[%0d] carrier check: hand-off word %h energy %0d, run %s, centre energy %0d bin %0d fraction %0d, strongest energy %0d offset %0d bin %0d fraction %0d%s%s, %0d sets",
        cyc, handoff_word, handoff_energy, run_kind, centre.energy, centre.location.bin,
        carrier_fraction(centre), strongest.energy, strongest.location.offset,
        strongest.location.bin, carrier_fraction(strongest), notes,
        fll_running ? ", FLL running" : "", sets);
    if (want < 0) begin
      expect_true(sets == 0, $sformatf("carrier word %h set where none was due", set_word));
    end else begin
      expect_true(sets == 1, $sformatf("%0d carrier words set after the check, expected 1", sets));
      // Allow the drift of one sample, the word on either side of the middle sample
      expect_true(set_word - want <= carrier_drift && want - set_word <= carrier_drift, $sformatf(
                  "checked carrier word %h, expected %h", set_word, want));
      if (carrier_drift != 0)
        $display(
            "[%0d] carrier check: word %h set, %0d from the bench's", cyc, set_word, set_word - want
        );
      expect_true(fll_with_set == restart, $sformatf(
                  "FLL start %0d with the checked word, expected %0d", fll_with_set, restart));
      expect_true(set_cycle - whole_result_cycle == check_cycles, $sformatf(
                  "checked word set %0d cycles after the preamble run result, expected %0d",
                  set_cycle - whole_result_cycle,
                  check_cycles
                  ));
    end
    if (!uw_first) pulse_burst("uw_found");
    end_burst_checked("complete");
  endtask

  // FLL pull-in of the carrier check case
  int carrier_fll_dumps = 0;
  int carrier_dump_chips = 16;

  // Check the word of every hand-off on the preamble run's centre cell
  task automatic case_carrier_check();
    int corrected = 0;
    int runs_moved = 0;
    bit due;
    configure_paths();
    cfg.fll_dumps = 16'(carrier_fll_dumps);
    cfg.dump_chips = SF_W'(carrier_dump_chips);
    whole_at_samples = 1;
    @(negedge clk);
    ctrl.enable <= 1'b1;
    for (int n = 0; n < 16; n++) begin
      carrier_check_burst(n, n < 4 || n % 4 != 3, n == 4, due);
      if (due && n != 4) corrected++;
      if (carrier_fll_dumps != 0 && carrier_drift == 0 && path_acq_window < 2 * path_period) begin
        if (n == 5) expect_true(!due, "estimate half a bin from the word set with the FLL on");
        if (n == 6) expect_true(due, "estimate beyond half a bin from the word not set");
      end
      if (!preamble_exact) runs_moved++;
    end
    $display("[%0d] carrier check: %0d of 16 bursts corrected, %0d runs moved on", cyc, corrected,
             runs_moved);
    if (path_acq_window >= 2 * path_period)
      expect_true(corrected == 0, $sformatf("%0d bursts corrected with N of 2P or more", corrected
                  ));
    else if (carrier_fll_dumps == 0)
      expect_true(corrected == 14, $sformatf(
                  "%0d of 14 bursts corrected with the FLL off", corrected));
    else
      expect_true(corrected >= 8, $sformatf("only %0d of 16 bursts due for a correction", corrected
                  ));
  endtask

  // A compare result in the cycle that enters REACQ must still reach the path search
  string pulse_step = "pair";

  task automatic case_reacq_pulse();
    int chosen, finger, entry, log_from, previous;
    longint start;
    bit met;
    string want;
    plan_t p;
    configure_paths();
    want = (pulse_step == "pair") ? "STEP_PAIR_WAIT" : "STEP_COMPARE_WAIT";
    $display("[%0d] compare result of %s in the REACQ entry cycle", cyc, want);

    // Hand off, lock finger 0 and give a second path to finger 1
    p = single_detection(1, chosen);
    plan_q.push_back(p);
    previous = handoff_count;
    @(negedge clk);
    ctrl.enable <= 1'b1;
    wait_handoff(previous, 20000);
    foreach (finger_log[i])
      if (finger_log[i].cmd.assign_valid) main_start = longint'(finger_log[i].cmd.start_index);
    foreach (gen_log[i]) if (gen_log[i].op == GEN_JUMP) main_phase = longint'(gen_log[i].phase);
    pulse_burst("start");
    finger_lock_req[0] = 1;
    finger_strength[0] = 100;
    log_from = finger_log.size();
    path_plan_q.push_back(path_plan('{5}, 200));
    wait_assign(log_from, 8000 + 4 * path_sf, finger, entry);
    expect_true(finger == 1, $sformatf("first path went to finger %0d, expected 1", finger));
    finger_lock_req[1] = 1;
    finger_strength[1] = 60;
    wait_cycles(200);

    // Queue a candidate for the candidate compare
    if (pulse_step != "pair") path_plan_q.push_back(path_plan('{-6}, 200));

    // Find a compare one cycle from its result in the chosen step
    start = cyc;
    met   = 0;
    while (!met && cyc - start < 40000) begin
      @(negedge clk);
      met = u_dut.u_path.u_compare.step_r.name() == "STEP_FLAGS" &&
          u_dut.u_path.step_r.name() == want;
    end
    expect_true(met, $sformatf("no compare in %s within 40,000 cycles", want));

    // Drop every lock so that REACQ is entered in the cycle of the result
    @(posedge clk);
    foreach (finger_lock_req[f]) finger_lock_req[f] = 0;
    @(negedge clk);
    #1;
    expect_true(u_dut.go_reacq && u_dut.u_path.compare_done, $sformatf(
                "REACQ entry %0d and compare result %0d not in one cycle",
                u_dut.go_reacq,
                u_dut.u_path.compare_done
                ));
    $display("[%0d] REACQ entry with the compare result of %s", cyc, u_dut.u_path.step_r.name());
    log_from = finger_log.size();

    // The path search must go on and assign the candidate in REACQ
    if (pulse_step == "pair") path_plan_q.push_back(path_plan('{-6}, 200));
    wait_assign(log_from, 8000 + 4 * path_sf, finger, entry);
    expect_true(finger == 2, $sformatf("REACQ path went to finger %0d, expected 2", finger));
    if (finger == 2) check_path_finger(2, entry, -6);
    expect_true(state == CH_REACQ, "left REACQ before a finger locked");
    finger_lock_req[2] = 1;
    finger_strength[2] = 90;
    wait_cycles(4);
    expect_true(state == CH_TRACK, "no return to TRACK after the new finger locked");
    end_burst_checked("complete");
  endtask

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "level1";
    trace = $test$plusargs("trace");
    if (!$value$plusargs("index_start=%d", index_start)) index_start = 0;
    void'($value$plusargs("index_every=%d", index_every));
    if (!$value$plusargs("period=%d", path_period)) path_period = 1023;
    if (!$value$plusargs("sf=%d", path_sf)) path_sf = 16;
    if (!$value$plusargs("segments=%d", path_segments)) path_segments = 16;
    if (!$value$plusargs("window=%d", path_acq_window)) path_acq_window = 256;
    if (!$value$plusargs("sym_phase=%d", sym_phase_rate)) sym_phase_rate = 0;
    if (!$value$plusargs("sym_phase_late=%d", sym_phase_late)) sym_phase_late = 0;
    void'($value$plusargs("first_start=%d", first_start_bound));
    void'($value$plusargs("pulse_step=%s", pulse_step));
    void'($value$plusargs("fll_dumps=%d", carrier_fll_dumps));
    void'($value$plusargs("carrier_drift=%d", carrier_drift));
    void'($value$plusargs("dump_chips=%d", carrier_dump_chips));
    $display("tb_dwell: case %s", test_case);
    cfg = default_cfg();
    ctrl = '0;
    burst_event = '0;
    acq_result = '0;
    for (int f = 0; f < NUM_FINGERS; f++) begin
      finger_lock_req[f] = 0;
      finger_bias[f] = 0;
      finger_strength[f] = 0;
      finger_freq[f] = $urandom_range(40000) - 20000;
    end
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(5);
    expect_true(state == CH_IDLE && !tracking, "not IDLE after reset");

    case (test_case)
      "level1":        case_level1();
      "tree3":         case_tree3();
      "bursts":        case_bursts();
      "lockloss":      case_lockloss();
      "lock_ending":   case_lock_ending();
      "disable":       case_disable();
      "detect":        case_detect();
      "paths":         case_paths();
      "main_move":     case_main_move();
      "flank":         case_flank();
      "reacq_pulse":   case_reacq_pulse();
      "reload":        case_reload();
      "triggered":     case_triggered();
      "flat":          case_flat();
      "growth":        case_growth();
      "carrier_check": case_carrier_check();
      default: begin
        $display("TEST FAILED: unknown case %s", test_case);
        $finish;
      end
    endcase

    wait_cycles(10);
    $display("tb_dwell: %0d path runs in REACQ, %0d path runs aborted at the entry to REACQ",
             reacq_runs, restarts);
    $display("tb_dwell: %0d hand-offs, %0d FLL biases checked, %0d of them not 0", handoff_count,
             bias_count, bias_nonzero);
    $display("tb_dwell: %0d checks, %0d errors, %0d cycles", checks, errors, cyc);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
