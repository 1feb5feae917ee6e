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
  localparam int CFG_SETTLE = 2;
  localparam int SETTLE_W = 2;
  // Cover the arithmetic, the 128-cycle jump and the arm at one sample per cycle
  localparam int HANDOFF_LEAD = 192;
  localparam int PATH_LEAD = 1024;
  localparam int ARM_MIN = 136;
  localparam int JUMP_CYCLES = 128;
  localparam int SHORT_START = 16;
  localparam int GAP_W = 16;
  localparam int GUARD_W = $clog2(JUMP_CYCLES + 2);
  localparam int REACQ_COUNT_W = 16;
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
    STEP_TRACK
  } step_e;

  // Control state
  channel_state_e                     state_r;
  step_e                              step_r;
  channel_state_e                     release_target_r;
  logic           [     FINGER_W-1:0] release_count_r;
  logic           [     SETTLE_W-1:0] settle_r;
  logic                               first_run_r;
  logic           [      LEVEL_W-1:0] level_r;
  logic           [    NUM_PEAKS-1:0] candidate_mask_r;
  cell_t          [    NUM_PEAKS-1:0] candidate_cell_r;
  logic           [       PEAK_W-1:0] chosen_r;
  logic           [     FINGER_W-1:0] main_r;
  logic                               lock_seen_r;
  logic           [REACQ_COUNT_W-1:0] reacq_count_r;
  logic                               reacq_expired_r;

  // Command slots
  acq_cmd_t                           acq_cmd_r;
  logic                               acq_valid_r;
  logic                               run_active_r;
  logic                               abort_r;
  logic                               abort_pending_r;
  gen_cmd_t                           gen_cmd_r;
  logic                               gen_valid_r;
  finger_cmd_t                        finger_cmd_r;
  carrier_cmd_t                       carrier_r;
  dwell_event_t                       event_r;
  /* verilator lint_off UNUSEDSIGNAL */
  acq_result_t                        result_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hand-off timing
  logic           [      SLACK_W-1:0] elapsed_r;
  logic                               index_bit_r;
  logic           [      GUARD_W-1:0] jump_guard_r;
  logic           [        GEN_W-1:0] jump_gen_r;

  // Path search
  logic                               path_start;
  logic                               path_enable;
  logic                               path_busy;
  logic                               path_gen_load;
  gen_cmd_t                           path_gen_cmd;
  logic                               path_acq_load;
  acq_cmd_t                           path_acq_cmd;
  logic                               path_detect_start;
  logic                               path_handoff_start;
  logic           [       PEAK_W-1:0] path_chosen;
  finger_cmd_t                        path_finger_cmd;
  logic                               path_discard;
  logic                               path_main_set;
  logic           [     FINGER_W-1:0] path_main;
  logic           [  NUM_FINGERS-1:0] assigned;
  logic           [       PEAK_W-1:0] chosen;

  // Verify locations moved by the gap between runs
  logic           [        GAP_W-1:0] run_end_r;
  logic           [        GAP_W-1:0] verify_target_r     [NUM_PEAKS];
  logic           [        GAP_W-1:0] verify_shift        [NUM_PEAKS];

  // Sub-units
  logic                               detect_start_r;
  logic           [    NUM_PEAKS-1:0] detect_mask;
  logic           [     THRESH_W-1:0] detect_thresh;
  logic                               detect_eval_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [       PEAK_W-1:0] detect_eval_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               detect_eval_pass;
  logic                               detect_done;
  logic           [    NUM_PEAKS-1:0] detect_pass;
  logic                               detect_best_valid;
  logic           [       PEAK_W-1:0] detect_best;
  logic                               handoff_start_r;
  logic                               handoff_done;
  logic                               handoff_ok;
  logic           [ CODE_PHASE_W-1:0] handoff_phase;
  logic           [      INDEX_W-1:0] handoff_start_index;
  logic           [       FREQ_W-1:0] handoff_freq;
  logic           [      SLACK_W-1:0] handoff_slack;
  logic                               detect_start;
  logic                               handoff_start;

  // Status summaries
  logic           [  NUM_FINGERS-1:0] finger_locked;
  logic                               any_locked;
  logic                               all_lost;
  logic                               burst_end;
  logic                               tracking;
  logic                               releasing_to_idle;
  logic                               go_idle;
  logic                               go_end;
  logic                               go_lock_loss;
  logic                               go_reacq;
  logic                               go_release;
  logic                               gen_accept;
  logic                               acq_accept;
  logic                               run_done;
  logic           [              2:0] level_index;
  logic           [      LEVEL_W-1:0] last_level;
  logic                               main_symbol;
  logic                               slack_ok;
  logic           [        SLACK_W:0] slack_left_r;
  logic           [        SLACK_W:0] arm_need_r;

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
  assign go_release = go_idle || go_end || go_lock_loss;

  // Start the next path search once the slots are free
  assign path_enable = !go_release && !go_reacq;
  assign path_start = (step_r == STEP_TRACK) && !path_busy && !acq_valid_r && !run_active_r &&
      !abort_pending_r && !abort_r && !gen_valid_r;

  // Share detection and the hand-off arithmetic with the path search
  assign detect_start = detect_start_r || path_detect_start;
  assign handoff_start = handoff_start_r || path_handoff_start;
  assign chosen = path_busy ? path_chosen : chosen_r;

  // Check the slack when a jump or slew is accepted
  // The slack is registered, so one more sample than the limit is kept in hand
  assign slack_ok = !slack_left_r[SLACK_W] && (slack_left_r >= arm_need_r);

  always_ff @(posedge i_clk) begin
    slack_left_r <= {1'b0, handoff_slack} - {1'b0, elapsed_r};
    arm_need_r   <= (SLACK_W + 1)'(ARM_MIN + 3);
  end

  // Detection inputs
  always_comb begin
    detect_mask   = '1;
    detect_thresh = i_cfg.level[level_index].thresh;
    if (state_r == CH_VERIFY) detect_mask = candidate_mask_r;
    if (path_busy) detect_thresh = i_cfg.path_thresh;
  end

  snf_dwell_detect u_detect (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (detect_start),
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
      .i_start      (handoff_start),
      .i_ref_phase  (result_r.ref_phase),
      .i_dwell_start(result_r.dwell_start),
      .i_offset     (result_r.peak[chosen].location.offset),
      .i_bin        (result_r.peak[chosen].location.bin),
      .i_lead       (path_busy ? SLACK_W'(PATH_LEAD) : SLACK_W'(HANDOFF_LEAD)),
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

  snf_dwell_path #(
      .SLACK_W(SLACK_W)
  ) u_path (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (i_cfg),
      .i_index              (i_index),
      .i_reacq              (state_r == CH_REACQ),
      .i_start              (path_start),
      .i_enable             (path_enable),
      .i_release            (go_release),
      .i_handoff_assign     (step_r == STEP_HANDOFF_ASSIGN),
      .o_busy               (path_busy),
      .i_gen_busy           (gen_valid_r),
      .i_gen_accept         (gen_accept),
      .o_gen_load           (path_gen_load),
      .o_gen_cmd            (path_gen_cmd),
      .o_acq_load           (path_acq_load),
      .o_acq_cmd            (path_acq_cmd),
      .i_run_done           (run_done),
      .o_detect_start       (path_detect_start),
      .i_detect_done        (detect_done),
      .i_detect_pass        (detect_pass),
      .o_handoff_start      (path_handoff_start),
      .o_chosen             (path_chosen),
      .i_handoff_done       (handoff_done),
      .i_handoff_ok         (handoff_ok),
      .i_handoff_phase      (handoff_phase),
      .i_handoff_start_index(handoff_start_index),
      .i_slack_ok           (slack_ok),
      .i_slack_left         (slack_left_r),
      .i_code               (i_code),
      .i_finger_status      (i_finger_status),
      .i_finger_cmd         (o_finger_cmd),
      .o_finger_cmd         (path_finger_cmd),
      .i_main               (main_r),
      .o_main_set           (path_main_set),
      .o_main               (path_main),
      .o_discard            (path_discard),
      .o_assigned           (assigned)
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
      jump_guard_r     <= '0;
      jump_gen_r       <= '0;
      run_end_r        <= '0;
      verify_target_r  <= '{default: '0};
    end else begin
      finger_cmd_r    <= '0;
      carrier_r       <= '0;
      event_r         <= '0;
      abort_r         <= 1'b0;
      detect_start_r  <= 1'b0;
      handoff_start_r <= 1'b0;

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

      if (go_release) begin
        // Stop the run and release every finger
        step_r                     <= STEP_RELEASE;
        release_target_r           <= go_idle ? CH_IDLE : CH_SEARCH;
        release_count_r            <= FINGER_W'(1);
        finger_cmd_r.release_valid <= 1'b1;
        finger_cmd_r.finger        <= '0;
        carrier_r.restore          <= 1'b1;
        event_r.lock_loss          <= go_lock_loss;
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
            // Take the slots and the main finger as the path search asks
            if (path_gen_load) begin
              gen_valid_r <= 1'b1;
              gen_cmd_r   <= path_gen_cmd;
            end
            if (path_acq_load) begin
              acq_valid_r <= 1'b1;
              acq_cmd_r   <= path_acq_cmd;
            end
            if (path_main_set) begin
              main_r <= path_main;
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
      if (handoff_start) begin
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
  assign o_finger_cmd    = finger_cmd_r | path_finger_cmd;

  always_comb begin
    o_carrier_cmd = carrier_r;
    o_carrier_cmd.discard = carrier_r.discard || path_discard;
  end

  assign o_state       = state_r;
  assign o_tracking    = tracking;
  assign o_main_finger = main_r;
  assign o_event       = event_r;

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
      tracking && step_r != STEP_RELEASE |-> assigned[main_r])
  else $error("snf_dwell: main finger %0d is not assigned while tracking", main_r);

  a_abort_with_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_acq_abort |-> !run_active_r && !o_acq_cmd_valid)
  else $error("snf_dwell: abort while a run is still counted as active");
`endif

endmodule
