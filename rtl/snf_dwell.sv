// Channel control

module snf_dwell
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    input ctrl_t i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [INDEX_W-1:0] i_index,

    // Acquisition engine
    output acq_cmd_t    o_acq_cmd,
    output logic        o_acq_cmd_valid,
    input  logic        i_acq_cmd_ready,
    output logic        o_acq_abort,
    input  acq_result_t i_acq_result,

    // Code generators
    output gen_cmd_t                  o_gen_cmd,
    output logic                      o_gen_cmd_valid,
    input  logic                      i_gen_cmd_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_chip_t [NUM_GENS-1:0] i_code,
    /* verilator lint_on UNUSEDSIGNAL */

    // Fingers
    output finger_cmd_t                      o_finger_cmd,
    input  finger_status_t [NUM_FINGERS-1:0] i_finger_status,

    // Carrier loops and burst framing
    output carrier_cmd_t o_carrier_cmd,
    /* verilator lint_off UNUSEDSIGNAL */
    input  burst_event_t i_burst_event,
    /* verilator lint_on UNUSEDSIGNAL */

    // State and events
    output channel_state_e                o_state,
    output logic                          o_tracking,
    output logic           [FINGER_W-1:0] o_main_finger,
    output dwell_event_t                  o_event
);

  localparam int PEAK_W = $clog2(NUM_PEAKS);
  localparam int SLACK_W = 16;
  localparam int DELAY_W = 32;
  localparam int SLEW_W = CODE_PHASE_W + 1;
  localparam int CFG_SETTLE = 2;
  localparam int SETTLE_W = 2;
  // Cover the arithmetic, the 128-cycle jump and the arm at one sample per cycle
  localparam int HANDOFF_LEAD = 192;
  localparam int PATH_LEAD = 1024;
  localparam int ARM_MIN = 136;
  localparam int SLEW_MARGIN = 64;
  localparam int JUMP_CYCLES = 128;
  localparam int SHORT_START = 16;
  localparam int LONG_START = 576;
  // Samples from the index reaching the path target to the run being taken
  localparam int HOLD_LATENCY = 3;
  localparam int AIM_W = CODE_PHASE_W + 3;
  localparam int AIM_MARGIN = 256;
  localparam int HALF_W = INDEX_W / 2;
  localparam int GAP_W = 16;
  localparam int GUARD_W = $clog2(JUMP_CYCLES + 2);
  localparam int REACQ_COUNT_W = 16;
  localparam int PAIRS = NUM_FINGERS * (NUM_FINGERS - 1) / 2;
  localparam int PAIR_W = $clog2(PAIRS + 1);
  localparam logic [PHASE_W-1:0] NOMINAL_FREQ = 32'h8000_0000;

  typedef enum logic [5:0] {
    STEP_IDLE,
    STEP_RELEASE,
    STEP_SETTLE,
    STEP_GEN_RESET,
    STEP_RUN,
    STEP_WAIT,
    STEP_DETECT,
    STEP_VERIFY_END,
    STEP_VERIFY_GAP,
    STEP_HANDOFF_CALC,
    STEP_HANDOFF_ISSUE,
    STEP_HANDOFF_JUMP,
    STEP_HANDOFF_RETRY,
    STEP_HANDOFF_ASSIGN,
    STEP_HANDOFF_CARRIER,
    STEP_HANDOFF_FLL,
    STEP_TRACK,
    STEP_PATH_COPY,
    STEP_PATH_READ,
    STEP_PATH_LAG,
    STEP_PATH_WRAP,
    STEP_PATH_AIM,
    STEP_PATH_AHEAD,
    STEP_PATH_TARGET,
    STEP_PATH_ARM,
    STEP_PATH_HOLD,
    STEP_PATH_WAIT,
    STEP_PATH_DETECT,
    STEP_PATH_NEXT,
    STEP_PATH_CALC,
    STEP_PATH_COMPARE,
    STEP_PATH_COMPARE_WAIT,
    STEP_PATH_DECIDE,
    STEP_ASSIGN_COPY,
    STEP_ASSIGN_READ,
    STEP_ASSIGN_SLEW_CALC,
    STEP_ASSIGN_SLEW,
    STEP_ASSIGN_FINGER,
    STEP_PAIR_NEXT,
    STEP_PAIR_WAIT
  } step_e;

  // Control state
  channel_state_e                                       state_r;
  step_e                                                step_r;
  channel_state_e                                       release_target_r;
  logic           [     FINGER_W-1:0]                   release_count_r;
  logic           [     SETTLE_W-1:0]                   settle_r;
  logic                                                 first_run_r;
  logic           [      LEVEL_W-1:0]                   level_r;
  logic           [    NUM_PEAKS-1:0]                   candidate_mask_r;
  cell_t          [    NUM_PEAKS-1:0]                   candidate_cell_r;
  logic           [       PEAK_W-1:0]                   chosen_r;
  logic           [     FINGER_W-1:0]                   main_r;
  logic                                                 lock_seen_r;
  logic           [REACQ_COUNT_W-1:0]                   reacq_count_r;
  logic                                                 reacq_expired_r;
  logic                                                 path_mode_r;

  // Command slots
  acq_cmd_t                                             acq_cmd_r;
  logic                                                 acq_valid_r;
  logic                                                 run_active_r;
  logic                                                 abort_r;
  logic                                                 abort_pending_r;
  gen_cmd_t                                             gen_cmd_r;
  logic                                                 gen_valid_r;
  finger_cmd_t                                          finger_cmd_r;
  carrier_cmd_t                                         carrier_r;
  dwell_event_t                                         event_r;
  /* verilator lint_off UNUSEDSIGNAL */
  acq_result_t                                          result_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hand-off timing
  logic           [      SLACK_W-1:0]                   elapsed_r;
  logic                                                 index_bit_r;
  logic           [      GUARD_W-1:0]                   jump_guard_r;
  logic           [        GEN_W-1:0]                   jump_gen_r;

  // Fingers as seen by the path search
  logic           [  NUM_FINGERS-1:0]                   assigned_r;
  logic           [  NUM_FINGERS-1:0][     INDEX_W-1:0] snap_index;
  logic           [  NUM_FINGERS-1:0][      FINE_W-1:0] snap_fine;
  logic           [  NUM_FINGERS-1:0][CODE_PHASE_W-1:0] snap_phase;
  logic           [    NUM_PEAKS-1:0]                   path_pass_r;
  logic           [       PEAK_W-1:0]                   path_next_r;
  logic           [     FINGER_W-1:0]                   compare_finger_r;
  logic                                                 compare_done_r;
  logic                                                 near_r;
  logic                                                 within_r;
  logic signed    [      DELAY_W-1:0]                   main_delay_r;
  logic           [     FINGER_W-1:0]                   target_r;
  logic           [ CODE_PHASE_W-1:0]                   copy_phase_r;
  logic           [      INDEX_W-1:0]                   main_index_r;
  logic           [       FINE_W-1:0]                   main_fine_r;
  logic           [ CODE_PHASE_W-1:0]                   main_phase_r;
  logic           [       PAIR_W-1:0]                   pair_r;

  // Start of a path run
  logic signed    [        AIM_W-1:0]                   aim_r;
  logic signed    [        AIM_W-1:0]                   aim_base_r;
  logic           [        AIM_W-1:0]                   aim_ext;
  logic           [      INDEX_W-1:0]                   path_target_r;
  logic                                                 path_carry_r;
  logic           [      INDEX_W-1:0]                   index_r;
  logic           [      INDEX_W-1:0]                   index_ahead;
  logic                                                 path_reached_r;

  // Verify locations moved by the gap between runs
  logic           [        GAP_W-1:0]                   run_end_r;
  logic           [        GAP_W-1:0]                   verify_target_r     [NUM_PEAKS];
  logic           [        GAP_W-1:0]                   verify_shift        [NUM_PEAKS];

  // Sub-units
  logic                                                 detect_start_r;
  logic           [    NUM_PEAKS-1:0]                   detect_mask;
  logic           [     THRESH_W-1:0]                   detect_thresh;
  logic                                                 detect_eval_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [       PEAK_W-1:0]                   detect_eval_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 detect_eval_pass;
  logic                                                 detect_done;
  logic           [    NUM_PEAKS-1:0]                   detect_pass;
  logic                                                 detect_best_valid;
  logic           [       PEAK_W-1:0]                   detect_best;
  logic                                                 handoff_start_r;
  logic                                                 handoff_done;
  logic                                                 handoff_ok;
  logic           [ CODE_PHASE_W-1:0]                   handoff_phase;
  logic           [      INDEX_W-1:0]                   handoff_start_index;
  logic           [       FREQ_W-1:0]                   handoff_freq;
  logic           [      SLACK_W-1:0]                   handoff_slack;
  logic                                                 compare_start_r;
  logic           [      INDEX_W-1:0]                   compare_cand_index;
  logic           [       FINE_W-1:0]                   compare_cand_fine;
  logic           [ CODE_PHASE_W-1:0]                   compare_cand_phase;
  logic           [     FINGER_W-1:0]                   compare_ref;
  logic           [              5:0]                   compare_window;
  logic                                                 compare_done;
  logic signed    [      DELAY_W-1:0]                   compare_delay;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                 compare_far;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 compare_near;
  logic                                                 compare_within;
  logic                                                 slew_start_r;
  logic                                                 slew_done;
  logic                                                 slew_ok;
  logic signed    [       SLEW_W-1:0]                   slew;

  // Status summaries
  logic           [  NUM_FINGERS-1:0]                   finger_locked;
  logic                                                 any_locked;
  logic                                                 all_lost;
  logic                                                 burst_end;
  logic                                                 tracking;
  logic                                                 releasing_to_idle;
  logic                                                 go_idle;
  logic                                                 go_end;
  logic                                                 go_lock_loss;
  logic                                                 go_reacq;
  logic                                                 gen_accept;
  logic                                                 acq_accept;
  logic                                                 run_done;
  logic           [              2:0]                   level_index;
  logic           [      LEVEL_W-1:0]                   last_level;
  logic                                                 main_symbol;
  logic                                                 slack_ok;
  logic                                                 slew_slack_ok;
  logic           [        SLACK_W:0]                   slack_left_r;
  logic           [        SLACK_W:0]                   arm_need_r;
  logic           [        SLACK_W:0]                   slew_need_r;
  logic                                                 path_found;
  logic           [       PEAK_W-1:0]                   path_found_index;
  logic                                                 compare_found;
  logic           [     FINGER_W-1:0]                   compare_found_index;
  logic                                                 free_found;
  logic           [     FINGER_W-1:0]                   free_index;
  logic                                                 evict_found;
  logic           [     FINGER_W-1:0]                   evict_index;
  logic           [     FINGER_W-1:0]                   pair_low;
  logic           [     FINGER_W-1:0]                   pair_high;
  logic           [     FINGER_W-1:0]                   weaker;
  logic           [     FINGER_W-1:0]                   strongest;

  for (genvar f = 0; f < NUM_FINGERS; f++) begin : g_locked
    assign finger_locked[f] = i_finger_status[f].active && i_finger_status[f].locked;
  end

  assign any_locked = |finger_locked;
  assign all_lost = lock_seen_r && !any_locked;
  assign burst_end = i_burst_event.complete || i_burst_event.uw_miss ||
      i_burst_event.truncated || i_burst_event.aborted;
  assign tracking = (state_r == CH_TRACK) || (state_r == CH_REACQ);
  assign releasing_to_idle = (step_r == STEP_RELEASE) && (release_target_r == CH_IDLE);
  assign gen_accept = gen_valid_r && i_gen_cmd_ready;
  assign acq_accept = acq_valid_r && i_acq_cmd_ready;
  assign run_done = run_active_r && i_acq_result.done;
  assign level_index = 3'(level_r - LEVEL_W'(1));
  assign last_level = (i_cfg.acq_levels == '0) ? LEVEL_W'(1) : i_cfg.acq_levels;
  assign main_symbol = i_finger_status[main_r].chip_valid && i_finger_status[main_r].sym_start;

  // Pick the exit that wins this cycle
  assign go_idle = !i_ctrl.enable && (state_r != CH_IDLE) && !releasing_to_idle;
  assign go_end = !go_idle && tracking && burst_end && (step_r != STEP_RELEASE);
  assign go_lock_loss = !go_idle && !go_end && (state_r == CH_TRACK) && (step_r != STEP_RELEASE) &&
      (step_r >= STEP_TRACK) && all_lost && !i_burst_event.in_burst;
  assign go_reacq = !go_idle && !go_end && (state_r == CH_TRACK) && (step_r != STEP_RELEASE) &&
      (step_r >= STEP_TRACK) && all_lost && i_burst_event.in_burst;

  // Check the slack when a jump or slew is accepted
  // The slack is registered, so one more sample than the limit is kept in hand
  assign slack_ok = !slack_left_r[SLACK_W] && (slack_left_r >= arm_need_r);
  assign slew_slack_ok = slack_ok && (slack_left_r >= slew_need_r);

  always_ff @(posedge i_clk) begin
    slack_left_r <= {1'b0, handoff_slack} - {1'b0, elapsed_r};
    arm_need_r   <= (SLACK_W + 1)'(ARM_MIN + 3);
    if (slew_done) slew_need_r <= (SLACK_W + 1)'(slew >>> 1) + (SLACK_W + 1)'(SLEW_MARGIN + 1);
  end

  // Time the path run
  // The run is held until the main path's last reference chip falls on offset N/2 of its first
  // dwell. The index register, the compare and the command slot take HOLD_LATENCY samples.
  assign aim_ext = aim_r;
  assign index_ahead = index_r - path_target_r;

  always_ff @(posedge i_clk) begin
    aim_base_r <= AIM_W'({i_cfg.acq_segments, 7'd0}) - AIM_W'(i_cfg.acq_window >> 1) -
        AIM_W'(2 + LONG_START + HOLD_LATENCY);
    index_r <= i_index;
    path_reached_r <= !index_ahead[INDEX_W-1];
  end

  // Find the next passing path candidate
  always_comb begin
    path_found = 1'b0;
    path_found_index = '0;
    for (int i = NUM_PEAKS - 1; i >= 0; i--) begin
      if (path_pass_r[i] && PEAK_W'(i) >= path_next_r) begin
        path_found = 1'b1;
        path_found_index = PEAK_W'(i);
      end
    end
  end

  snf_dwell_fingers u_fingers (
      .i_clk          (i_clk),
      .i_finger_status(i_finger_status),
      .i_assigned     (assigned_r),
      .i_main         (main_r),
      .i_assign_valid (finger_cmd_r.assign_valid),
      .i_assign_finger(finger_cmd_r.finger),
      .i_assign_index (finger_cmd_r.start_index),
      .i_assign_phase (handoff_phase),
      .o_snap_index   (snap_index),
      .o_snap_fine    (snap_fine),
      .o_snap_phase   (snap_phase),
      .i_compare_from (compare_finger_r),
      .i_compare_done (compare_done_r),
      .o_compare_found(compare_found),
      .o_compare_index(compare_found_index),
      .o_free_found   (free_found),
      .o_free_index   (free_index),
      .o_evict_found  (evict_found),
      .o_evict_index  (evict_index),
      .i_pair         (pair_r),
      .o_pair_low     (pair_low),
      .o_pair_high    (pair_high),
      .o_weaker       (weaker),
      .o_strongest    (strongest)
  );

  // Detection inputs
  always_comb begin
    detect_mask   = '1;
    detect_thresh = i_cfg.level[level_index].thresh;
    if (state_r == CH_VERIFY) detect_mask = candidate_mask_r;
    if (path_mode_r) detect_thresh = i_cfg.path_thresh;
  end

  snf_dwell_detect u_detect (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (detect_start_r),
      .i_mask      (detect_mask),
      .i_peak      (result_r.peak),
      .i_noise_sum (result_r.noise_sum),
      .i_thresh    (detect_thresh),
      .i_window    (i_cfg.acq_window),
      .o_eval_valid(detect_eval_valid),
      .o_eval_index(detect_eval_index),
      .o_eval_pass (detect_eval_pass),
      .o_done      (detect_done),
      .o_pass      (detect_pass),
      .o_best_valid(detect_best_valid),
      .o_best      (detect_best)
  );

  snf_dwell_handoff u_handoff (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (handoff_start_r),
      .i_ref_phase  (result_r.ref_phase),
      .i_dwell_start(result_r.dwell_start),
      .i_offset     (result_r.peak[chosen_r].location.offset),
      .i_bin        (result_r.peak[chosen_r].location.bin),
      .i_lead       (path_mode_r ? SLACK_W'(PATH_LEAD) : SLACK_W'(HANDOFF_LEAD)),
      .i_index      (i_index),
      .i_segments   (i_cfg.acq_segments),
      .i_period     (i_cfg.code_period),
      .i_centre     (i_cfg.search_centre),
      .o_done       (handoff_done),
      .o_ok         (handoff_ok),
      .o_phase      (handoff_phase),
      .o_start_index(handoff_start_index),
      .o_freq       (handoff_freq),
      .o_slack      (handoff_slack)
  );

  // Compare a candidate with a finger, or a finger with another
  always_comb begin
    if (step_r == STEP_PAIR_NEXT || step_r == STEP_PAIR_WAIT) begin
      compare_cand_index = snap_index[pair_high];
      compare_cand_fine  = snap_fine[pair_high];
      compare_cand_phase = snap_phase[pair_high];
      compare_ref        = pair_low;
    end else begin
      compare_cand_index = handoff_start_index;
      compare_cand_fine  = '0;
      compare_cand_phase = handoff_phase;
      compare_ref        = compare_finger_r;
    end
    compare_window = (state_r == CH_REACQ) ? i_cfg.reacq_window : i_cfg.path_window;
  end

  snf_dwell_compare u_compare (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (compare_start_r),
      .i_cand_index(compare_cand_index),
      .i_cand_fine (compare_cand_fine),
      .i_cand_phase(compare_cand_phase),
      .i_ref_index (snap_index[compare_ref]),
      .i_ref_fine  (snap_fine[compare_ref]),
      .i_ref_phase (snap_phase[compare_ref]),
      .i_period    (i_cfg.code_period),
      .i_window    (compare_window),
      .o_done      (compare_done),
      .o_delay     (compare_delay),
      .o_far       (compare_far),
      .o_near      (compare_near),
      .o_within    (compare_within)
  );

  snf_dwell_slew u_slew (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (slew_start_r),
      .i_target_index(handoff_start_index),
      .i_target_phase(handoff_phase),
      .i_main_index  (main_index_r),
      .i_main_fine   (main_fine_r),
      .i_main_phase  (main_phase_r),
      .i_copy_phase  (copy_phase_r),
      .i_delay       (main_delay_r),
      .i_period      (i_cfg.code_period),
      .o_done        (slew_done),
      .o_ok          (slew_ok),
      .o_slew        (slew)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= CH_IDLE;
      step_r           <= STEP_IDLE;
      release_target_r <= CH_IDLE;
      release_count_r  <= '0;
      settle_r         <= '0;
      first_run_r      <= 1'b1;
      level_r          <= LEVEL_W'(1);
      candidate_mask_r <= '0;
      candidate_cell_r <= '0;
      chosen_r         <= '0;
      main_r           <= '0;
      lock_seen_r      <= 1'b0;
      reacq_count_r    <= '0;
      reacq_expired_r  <= 1'b0;
      path_mode_r      <= 1'b0;
      acq_cmd_r        <= '0;
      acq_valid_r      <= 1'b0;
      run_active_r     <= 1'b0;
      abort_r          <= 1'b0;
      abort_pending_r  <= 1'b0;
      gen_cmd_r        <= '0;
      gen_valid_r      <= 1'b0;
      finger_cmd_r     <= '0;
      carrier_r        <= '0;
      event_r          <= '0;
      detect_start_r   <= 1'b0;
      handoff_start_r  <= 1'b0;
      compare_start_r  <= 1'b0;
      slew_start_r     <= 1'b0;
      jump_guard_r     <= '0;
      jump_gen_r       <= '0;
      assigned_r       <= '0;
      path_pass_r      <= '0;
      path_next_r      <= '0;
      compare_finger_r <= '0;
      compare_done_r   <= 1'b0;
      near_r           <= 1'b0;
      within_r         <= 1'b0;
      main_delay_r     <= '0;
      target_r         <= '0;
      pair_r           <= '0;
      aim_r            <= '0;
      path_target_r    <= '0;
      path_carry_r     <= 1'b0;
      run_end_r        <= '0;
      verify_target_r  <= '{default: '0};
    end else begin
      finger_cmd_r    <= '0;
      carrier_r       <= '0;
      event_r         <= '0;
      abort_r         <= 1'b0;
      detect_start_r  <= 1'b0;
      handoff_start_r <= 1'b0;
      compare_start_r <= 1'b0;
      slew_start_r    <= 1'b0;

      // Retire accepted commands and finished runs
      if (gen_accept) begin
        gen_valid_r <= 1'b0;
        if (gen_cmd_r.op == GEN_JUMP) begin
          jump_guard_r <= GUARD_W'(JUMP_CYCLES + 1);
          jump_gen_r   <= gen_cmd_r.gen;
        end
      end else if (jump_guard_r != '0) begin
        jump_guard_r <= jump_guard_r - 1'b1;
      end
      if (acq_accept) begin
        acq_valid_r <= 1'b0;
        if (abort_pending_r) begin
          abort_pending_r <= 1'b0;
          abort_r         <= 1'b1;
        end else begin
          run_active_r <= 1'b1;
        end
      end
      if (run_done) begin
        run_active_r <= 1'b0;
        result_r     <= i_acq_result;
      end

      // Count false alarms as verification drops them
      if (state_r == CH_VERIFY && detect_eval_valid && !detect_eval_pass) begin
        event_r.false_alarm <= 1'b1;
      end

      // Track lock and the main finger's symbols
      if (tracking && any_locked) lock_seen_r <= 1'b1;
      if (state_r == CH_REACQ && main_symbol && !reacq_expired_r) begin
        reacq_count_r <= reacq_count_r + 1'b1;
      end
      if (state_r == CH_REACQ && !reacq_expired_r && reacq_count_r >= i_cfg.reacq_timeout) begin
        reacq_expired_r       <= 1'b1;
        event_r.reacq_timeout <= 1'b1;
      end
      if (state_r == CH_REACQ && any_locked && step_r != STEP_RELEASE) state_r <= CH_TRACK;

      if (go_idle || go_end || go_lock_loss) begin
        // Stop the run and release every finger
        step_r                     <= STEP_RELEASE;
        release_target_r           <= go_idle ? CH_IDLE : CH_SEARCH;
        release_count_r            <= FINGER_W'(1);
        finger_cmd_r.release_valid <= 1'b1;
        finger_cmd_r.finger        <= '0;
        carrier_r.restore          <= 1'b1;
        event_r.lock_loss          <= go_lock_loss;
        path_mode_r                <= 1'b0;
        assigned_r                 <= '0;
        if (run_active_r && !i_acq_result.done && !acq_accept) begin
          run_active_r <= 1'b0;
          abort_r      <= 1'b1;
        end
        if (acq_accept && !abort_pending_r) begin
          run_active_r <= 1'b0;
          abort_r      <= 1'b1;
        end
        if (acq_valid_r && !acq_accept) abort_pending_r <= 1'b1;
      end else if (go_reacq) begin
        state_r         <= CH_REACQ;
        reacq_count_r   <= '0;
        reacq_expired_r <= 1'b0;
        event_r.reacq   <= 1'b1;
      end else begin
        case (step_r)
          STEP_IDLE: begin
            if (i_ctrl.enable) begin
              state_r          <= CH_SEARCH;
              step_r           <= STEP_SETTLE;
              settle_r         <= SETTLE_W'(CFG_SETTLE - 1);
              first_run_r      <= 1'b1;
              level_r          <= LEVEL_W'(1);
              event_r.boundary <= 1'b1;
            end
          end

          STEP_RELEASE: begin
            finger_cmd_r.release_valid <= 1'b1;
            finger_cmd_r.finger        <= release_count_r;
            release_count_r            <= release_count_r + 1'b1;
            if (release_count_r == FINGER_W'(NUM_FINGERS - 1)) begin
              state_r     <= release_target_r;
              lock_seen_r <= 1'b0;
              main_r      <= '0;
              if (release_target_r == CH_IDLE) begin
                step_r <= STEP_IDLE;
              end else begin
                step_r           <= STEP_SETTLE;
                settle_r         <= SETTLE_W'(CFG_SETTLE - 1);
                first_run_r      <= 1'b1;
                level_r          <= LEVEL_W'(1);
                event_r.boundary <= 1'b1;
              end
            end
          end

          STEP_SETTLE: begin
            // Wait for a configuration applied at the boundary
            if (settle_r != '0) begin
              settle_r <= settle_r - 1'b1;
            end else if (first_run_r) begin
              step_r <= STEP_GEN_RESET;
            end else begin
              step_r <= STEP_RUN;
            end
          end

          STEP_GEN_RESET: begin
            if (!gen_valid_r) begin
              gen_valid_r      <= 1'b1;
              gen_cmd_r        <= '0;
              gen_cmd_r.op     <= GEN_RESET;
              gen_cmd_r.gen    <= GEN_W'(GEN_ACQ);
              gen_cmd_r.source <= GEN_W'(GEN_ACQ);
              step_r           <= STEP_RUN;
            end
          end

          STEP_RUN: begin
            // Wait for the generator reset to be accepted before the run. A verify run also
            // waits for the engine to be ready, so it is accepted one cycle after the gap is read.
            if (!acq_valid_r && !run_active_r && !abort_pending_r && !abort_r && !gen_valid_r &&
                (state_r != CH_VERIFY || i_acq_cmd_ready)) begin
              acq_valid_r <= 1'b1;
              acq_cmd_r   <= '0;
              if (state_r == CH_VERIFY) begin
                // Move the candidates by the gap, drop those before the new window
                acq_cmd_r.mode   <= ACQ_RUN_VERIFY;
                acq_cmd_r.dwells <= i_cfg.level[level_index].dwells;
                for (int i = 0; i < NUM_PEAKS; i++) begin
                  acq_cmd_r.verify_mask[i] <= candidate_mask_r[i] &&
                      verify_shift[i][GAP_W-1:OFFSET_W] == '0;
                  acq_cmd_r.verify_location[i].offset <= verify_shift[i][OFFSET_W-1:0];
                  acq_cmd_r.verify_location[i].bin <= candidate_cell_r[i].bin;
                end
              end else begin
                acq_cmd_r.mode      <= ACQ_RUN_SEARCH;
                acq_cmd_r.dwells    <= i_cfg.level[0].dwells;
                acq_cmd_r.new_round <= !first_run_r;
              end
              first_run_r <= 1'b0;
              step_r      <= STEP_WAIT;
            end
          end

          STEP_WAIT: begin
            if (run_done) begin
              detect_start_r <= 1'b1;
              step_r         <= STEP_DETECT;
            end
          end

          STEP_DETECT: begin
            if (detect_done) begin
              if (detect_pass == '0) begin
                // Resume the search with its next round
                state_r          <= CH_SEARCH;
                step_r           <= STEP_SETTLE;
                settle_r         <= SETTLE_W'(CFG_SETTLE - 1);
                level_r          <= LEVEL_W'(1);
                event_r.boundary <= 1'b1;
              end else if (level_r >= last_level) begin
                state_r         <= CH_HANDOFF;
                step_r          <= STEP_HANDOFF_CALC;
                chosen_r        <= detect_best;
                handoff_start_r <= 1'b1;
              end else begin
                state_r          <= CH_VERIFY;
                step_r           <= STEP_VERIFY_END;
                level_r          <= level_r + 1'b1;
                candidate_mask_r <= detect_pass;
                for (int i = 0; i < NUM_PEAKS; i++) begin
                  candidate_cell_r[i] <= result_r.peak[i].location;
                end
                run_end_r <= result_r.dwell_start[GAP_W-1:0] + GAP_W'(i_cfg.acq_window);
              end
            end
          end

          STEP_VERIFY_END: begin
            run_end_r <= run_end_r - GAP_W'(SHORT_START);
            step_r    <= STEP_VERIFY_GAP;
          end

          STEP_VERIFY_GAP: begin
            for (int i = 0; i < NUM_PEAKS; i++) begin
              verify_target_r[i] <= run_end_r + GAP_W'(candidate_cell_r[i].offset);
            end
            step_r <= STEP_RUN;
          end

          STEP_HANDOFF_CALC: begin
            if (handoff_done) begin
              if (handoff_ok) begin
                step_r <= STEP_HANDOFF_ISSUE;
              end else begin
                state_r          <= CH_SEARCH;
                step_r           <= STEP_SETTLE;
                settle_r         <= SETTLE_W'(CFG_SETTLE - 1);
                level_r          <= LEVEL_W'(1);
                event_r.boundary <= 1'b1;
              end
            end
          end

          STEP_HANDOFF_ISSUE: begin
            if (!gen_valid_r) begin
              gen_valid_r     <= 1'b1;
              gen_cmd_r       <= '0;
              gen_cmd_r.op    <= GEN_JUMP;
              gen_cmd_r.gen   <= '0;
              gen_cmd_r.phase <= handoff_phase;
              step_r          <= STEP_HANDOFF_JUMP;
            end
          end

          STEP_HANDOFF_JUMP: begin
            // Recompute when the jump was accepted too late to arm in time
            if (gen_accept) begin
              if (slack_ok) begin
                step_r <= STEP_HANDOFF_ASSIGN;
              end else begin
                step_r <= STEP_HANDOFF_RETRY;
              end
            end
          end

          STEP_HANDOFF_RETRY: begin
            // Wait out the late jump, so the next one is not held behind it and late again
            if (jump_guard_r == '0) begin
              step_r          <= STEP_HANDOFF_CALC;
              handoff_start_r <= 1'b1;
            end
          end

          STEP_HANDOFF_ASSIGN: begin
            finger_cmd_r.assign_valid <= 1'b1;
            finger_cmd_r.finger       <= '0;
            finger_cmd_r.start_index  <= handoff_start_index;
            finger_cmd_r.nco_phase    <= '0;
            finger_cmd_r.nco_freq     <= NOMINAL_FREQ;
            assigned_r                <= NUM_FINGERS'(1);
            step_r                    <= STEP_HANDOFF_CARRIER;
          end

          STEP_HANDOFF_CARRIER: begin
            carrier_r.set_valid <= 1'b1;
            carrier_r.set_freq  <= handoff_freq;
            step_r              <= STEP_HANDOFF_FLL;
          end

          STEP_HANDOFF_FLL: begin
            carrier_r.fll_start <= 1'b1;
            event_r.handoff     <= 1'b1;
            main_r              <= '0;
            lock_seen_r         <= 1'b0;
            state_r             <= CH_TRACK;
            step_r              <= STEP_TRACK;
          end

          STEP_TRACK: begin
            // Start the next path search once the slots are free
            if (!acq_valid_r && !run_active_r && !abort_pending_r && !abort_r && !gen_valid_r) begin
              path_mode_r <= 1'b1;
              step_r      <= STEP_PATH_COPY;
            end
          end

          STEP_PATH_COPY: begin
            // Start the reference at the main finger's code phase
            gen_valid_r      <= 1'b1;
            gen_cmd_r        <= '0;
            gen_cmd_r.op     <= GEN_COPY;
            gen_cmd_r.gen    <= GEN_W'(GEN_ACQ);
            gen_cmd_r.source <= GEN_W'(main_r);
            step_r           <= STEP_PATH_READ;
          end

          STEP_PATH_READ: begin
            // Read the copied phase, which stays put until the run requests chips
            if (!gen_valid_r) begin
              copy_phase_r <= i_code[GEN_ACQ].epoch;
              main_index_r <= snap_index[main_r];
              main_phase_r <= snap_phase[main_r];
              step_r       <= STEP_PATH_LAG;
            end
          end

          STEP_PATH_LAG: begin
            aim_r  <= AIM_W'(copy_phase_r) - AIM_W'(main_phase_r);
            step_r <= STEP_PATH_WRAP;
          end

          STEP_PATH_WRAP: begin
            if (aim_r < 0) aim_r <= aim_r + AIM_W'(i_cfg.code_period);
            step_r <= STEP_PATH_AIM;
          end

          STEP_PATH_AIM: begin
            aim_r  <= (aim_r <<< 1) + aim_base_r;
            step_r <= STEP_PATH_AHEAD;
          end

          STEP_PATH_AHEAD: begin
            // Move a target too close or past by whole code periods
            if (aim_r < signed'(AIM_W'(AIM_MARGIN))) begin
              aim_r <= aim_r + AIM_W'({i_cfg.code_period, 1'b0});
            end else begin
              {path_carry_r, path_target_r[HALF_W-1:0]} <=
                  (HALF_W + 1)'(main_index_r[HALF_W-1:0]) + (HALF_W + 1)'(aim_ext[HALF_W-1:0]);
              step_r <= STEP_PATH_TARGET;
            end
          end

          STEP_PATH_TARGET: begin
            path_target_r[INDEX_W-1:HALF_W] <= main_index_r[INDEX_W-1:HALF_W] +
                {{(INDEX_W - AIM_W) {aim_ext[AIM_W-1]}}, aim_ext[AIM_W-1:HALF_W]} +
                HALF_W'(path_carry_r);
            step_r <= STEP_PATH_ARM;
          end

          STEP_PATH_ARM: begin
            // Wait one cycle for the compare to see the new target
            step_r <= STEP_PATH_HOLD;
          end

          STEP_PATH_HOLD: begin
            if (path_reached_r) begin
              acq_valid_r      <= 1'b1;
              acq_cmd_r        <= '0;
              acq_cmd_r.mode   <= ACQ_RUN_PATH;
              acq_cmd_r.dwells <= i_cfg.level[0].dwells;
              step_r           <= STEP_PATH_WAIT;
            end
          end

          STEP_PATH_WAIT: begin
            if (run_done) begin
              detect_start_r <= 1'b1;
              step_r         <= STEP_PATH_DETECT;
            end
          end

          STEP_PATH_DETECT: begin
            if (detect_done) begin
              path_pass_r <= detect_pass;
              path_next_r <= '0;
              step_r      <= STEP_PATH_NEXT;
            end
          end

          STEP_PATH_NEXT: begin
            if (path_found) begin
              chosen_r        <= path_found_index;
              handoff_start_r <= 1'b1;
              step_r          <= STEP_PATH_CALC;
            end else begin
              pair_r <= '0;
              step_r <= STEP_PAIR_NEXT;
            end
          end

          STEP_PATH_CALC: begin
            if (handoff_done) begin
              compare_finger_r <= '0;
              compare_done_r   <= 1'b0;
              near_r           <= 1'b0;
              within_r         <= 1'b0;
              if (handoff_ok) begin
                step_r <= STEP_PATH_COMPARE;
              end else begin
                path_next_r <= chosen_r + 1'b1;
                if (chosen_r == PEAK_W'(NUM_PEAKS - 1)) path_pass_r <= '0;
                step_r <= STEP_PATH_NEXT;
              end
            end
          end

          STEP_PATH_COMPARE: begin
            if (compare_found) begin
              compare_finger_r <= compare_found_index;
              compare_start_r  <= 1'b1;
              step_r           <= STEP_PATH_COMPARE_WAIT;
            end else begin
              step_r <= STEP_PATH_DECIDE;
            end
          end

          STEP_PATH_COMPARE_WAIT: begin
            if (compare_done) begin
              if (compare_finger_r == main_r) begin
                within_r     <= compare_within;
                main_delay_r <= compare_delay;
              end
              if (compare_near) near_r <= 1'b1;
              if (compare_finger_r == FINGER_W'(NUM_FINGERS - 1)) begin
                compare_done_r <= 1'b1;
              end else begin
                compare_finger_r <= compare_finger_r + 1'b1;
              end
              step_r <= STEP_PATH_COMPARE;
            end
          end

          STEP_PATH_DECIDE: begin
            // In REACQ a finger may be taken back for the candidate
            if (within_r && (state_r == CH_REACQ || !near_r) && (free_found || state_r == CH_REACQ) &&
                (free_found || evict_found)) begin
              target_r <= free_found ? free_index : evict_index;
              if (!free_found) begin
                finger_cmd_r.release_valid <= 1'b1;
                finger_cmd_r.finger        <= evict_index;
                assigned_r[evict_index]    <= 1'b0;
              end
              step_r <= STEP_ASSIGN_COPY;
            end else begin
              path_next_r <= chosen_r + 1'b1;
              if (chosen_r == PEAK_W'(NUM_PEAKS - 1)) path_pass_r <= '0;
              step_r <= STEP_PATH_NEXT;
            end
          end

          STEP_ASSIGN_COPY: begin
            if (!gen_valid_r) begin
              gen_valid_r      <= 1'b1;
              gen_cmd_r        <= '0;
              gen_cmd_r.op     <= GEN_COPY;
              gen_cmd_r.gen    <= GEN_W'(target_r);
              gen_cmd_r.source <= GEN_W'(main_r);
              step_r           <= STEP_ASSIGN_READ;
            end
          end

          STEP_ASSIGN_READ: begin
            // The copy shows in the generator's state the cycle after it is accepted
            if (!gen_valid_r) begin
              copy_phase_r <= i_code[target_r].epoch;
              main_index_r <= snap_index[main_r];
              main_fine_r  <= snap_fine[main_r];
              main_phase_r <= snap_phase[main_r];
              slew_start_r <= 1'b1;
              step_r       <= STEP_ASSIGN_SLEW_CALC;
            end
          end

          STEP_ASSIGN_SLEW_CALC: begin
            if (slew_done) begin
              if (slew_ok) begin
                gen_valid_r    <= 1'b1;
                gen_cmd_r      <= '0;
                gen_cmd_r.op   <= GEN_SLEW;
                gen_cmd_r.gen  <= GEN_W'(target_r);
                gen_cmd_r.slew <= slew;
                step_r         <= STEP_ASSIGN_SLEW;
              end else begin
                pair_r <= '0;
                step_r <= STEP_PAIR_NEXT;
              end
            end
          end

          STEP_ASSIGN_SLEW: begin
            if (gen_accept) begin
              pair_r <= '0;
              step_r <= slew_slack_ok ? STEP_ASSIGN_FINGER : STEP_PAIR_NEXT;
            end
          end

          STEP_ASSIGN_FINGER: begin
            finger_cmd_r.assign_valid <= 1'b1;
            finger_cmd_r.finger       <= target_r;
            finger_cmd_r.start_index  <= handoff_start_index;
            finger_cmd_r.nco_phase    <= '0;
            finger_cmd_r.nco_freq     <= NOMINAL_FREQ;
            assigned_r[target_r]      <= 1'b1;
            step_r                    <= STEP_PAIR_NEXT;
          end

          STEP_PAIR_NEXT: begin
            // Lock counts mean nothing while every finger has lost lock, so REACQ keeps all
            if (pair_r == PAIR_W'(PAIRS) || state_r == CH_REACQ) begin
              path_mode_r <= 1'b0;
              step_r      <= STEP_TRACK;
            end else if (assigned_r[pair_low] && assigned_r[pair_high]) begin
              compare_start_r <= 1'b1;
              step_r          <= STEP_PAIR_WAIT;
            end else begin
              pair_r <= pair_r + 1'b1;
            end
          end

          STEP_PAIR_WAIT: begin
            if (compare_done) begin
              // Release the weaker of two fingers on one path
              if (compare_near) begin
                finger_cmd_r.release_valid <= 1'b1;
                finger_cmd_r.finger        <= weaker;
                assigned_r[weaker]         <= 1'b0;
                if (weaker == main_r) begin
                  main_r            <= strongest;
                  carrier_r.discard <= 1'b1;
                end
              end
              pair_r <= pair_r + 1'b1;
              step_r <= STEP_PAIR_NEXT;
            end
          end

          default: step_r <= STEP_IDLE;
        endcase
      end

      // Start the AFC once the unique word is found
      if (tracking && i_burst_event.uw_found) carrier_r.afc_start <= 1'b1;
    end
  end

  // Count samples since the hand-off calculation started
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elapsed_r   <= '0;
      index_bit_r <= 1'b0;
    end else begin
      index_bit_r <= i_index[0];
      if (handoff_start_r) begin
        elapsed_r <= '0;
      end else if (i_index[0] != index_bit_r && elapsed_r != '1) begin
        elapsed_r <= elapsed_r + 1'b1;
      end
    end
  end

  // Offset of every candidate in a verify run that starts now
  always_comb begin
    for (int i = 0; i < NUM_PEAKS; i++) begin
      verify_shift[i] = verify_target_r[i] - i_index[GAP_W-1:0];
    end
  end

  assign o_acq_cmd       = acq_cmd_r;
  assign o_acq_cmd_valid = acq_valid_r;
  assign o_acq_abort     = abort_r;
  assign o_gen_cmd       = gen_cmd_r;
  assign o_gen_cmd_valid = gen_valid_r;
  assign o_finger_cmd    = finger_cmd_r;
  assign o_carrier_cmd   = carrier_r;
  assign o_state         = state_r;
  assign o_tracking      = tracking;
  assign o_main_finger   = main_r;
  assign o_event         = event_r;

`ifndef SYNTHESIS
  a_gen_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gen_cmd_valid && !i_gen_cmd_ready |=> o_gen_cmd_valid && $stable(
      o_gen_cmd
  ))
  else $error("snf_dwell: generator command dropped or changed before ready");

  a_acq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_acq_cmd_valid && !i_acq_cmd_ready |=> o_acq_cmd_valid && $stable(
      o_acq_cmd
  ))
  else $error("snf_dwell: acquisition command dropped or changed before ready");

  // The gap is read one cycle before acceptance, which holds only while ready stays high
  a_verify_taken_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_acq_cmd_valid
  ) && o_acq_cmd.mode == ACQ_RUN_VERIFY |-> i_acq_cmd_ready)
  else $error("snf_dwell: verify command not accepted when presented, its gap is stale");

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {CH_IDLE, CH_SEARCH, CH_VERIFY, CH_HANDOFF, CH_TRACK, CH_REACQ})
  else $error("snf_dwell: illegal channel state");

  a_step_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == CH_IDLE) == (step_r == STEP_IDLE))
  else $error("snf_dwell: step %0d in state %0d", step_r, state_r);

  a_no_strobe_in_jump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (jump_guard_r != '0) && (jump_gen_r < GEN_W'(NUM_FINGERS)) |->
      !i_finger_status[jump_gen_r[FINGER_W-1:0]].chip_valid)
  else $error("snf_dwell: finger %0d took a chip during the jump of its generator", jump_gen_r);

  a_one_finger_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_finger_cmd.assign_valid && o_finger_cmd.release_valid))
  else $error("snf_dwell: assign and release in one cycle");

  a_best_on_handoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_DETECT && detect_done && detect_pass != '0 |-> detect_best_valid)
  else $error("snf_dwell: candidates passed but none was chosen");

  a_main_assigned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tracking && step_r != STEP_RELEASE |-> assigned_r[main_r])
  else $error("snf_dwell: main finger %0d is not assigned while tracking", main_r);

  a_abort_with_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_acq_abort |-> !run_active_r && !o_acq_cmd_valid)
  else $error("snf_dwell: abort while a run is still counted as active");
`endif

endmodule
