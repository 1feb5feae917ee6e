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
    input logic i_cfg_pending,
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
    input  logic                      i_sym_phase,

    // Fingers
    output finger_cmd_t                      o_finger_cmd,
    input  finger_status_t [NUM_FINGERS-1:0] i_finger_status,

    // Carrier loops and burst framing
    output carrier_cmd_t o_carrier_cmd,
    input logic [FREQ_W-1:0] i_freq,
    input logic i_fll_running,
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_event_t i_burst_event,
    /* verilator lint_on UNUSEDSIGNAL */

    // State and events
    output channel_state_e                o_state,
    output logic                          o_tracking,
    output logic                          o_erase,
    output logic                          o_stamp_hold,
    output logic           [FINGER_W-1:0] o_main_finger,
    output dwell_event_t                  o_event
);

  localparam int PEAK_W = $clog2(NUM_PEAKS);
  localparam int SLACK_W = 16;
  localparam int CFG_SETTLE = 2;
  localparam int SETTLE_W = 2;
  localparam int PATH_LEAD = 1024;
  // Plan a finger for a path found in REACQ or a fade check closer, because its symbols are erased
  // until its first chip. The lead is sized for one sample per cycle, where each assigned finger
  // adds a compare of up to about 45 cycles before the slew, and the slew needs a quarter of the
  // lead and 65 samples more.
  localparam int REACQ_LEAD_BASE = 144;
  localparam int REACQ_LEAD_STEP = 64;
  localparam int PATH_ARM = 136;
  // Arm a finger of REACQ or a fade check on the slew margin alone. The finger's generator is
  // slewed, never jumped, so the arm of the longest jump would only delay its first chip.
  localparam int REACQ_ARM = 64;
  localparam int PREAMBLE_GAP_W = SLACK_W + 4;
  localparam int GUARD_W = $clog2(JUMP_BOUND + 2);
  localparam logic [PHASE_W-1:0] NOMINAL_FREQ = 32'h8000_0000;

  typedef enum logic [4:0] {
    STEP_IDLE,
    STEP_RELEASE,
    STEP_SETTLE,
    STEP_GEN_RESET,
    STEP_RUN,
    STEP_WAIT,
    STEP_DETECT,
    STEP_VERIFY,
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
  channel_state_e                      state_r;
  step_e                               step_r;
  channel_state_e                      release_target_r;
  logic           [      FINGER_W-1:0] release_count_r;
  logic           [      SETTLE_W-1:0] settle_r;
  logic                                first_run_r;
  logic           [        PEAK_W-1:0] chosen_r;
  logic                                early_r;
  logic           [      FINGER_W-1:0] main_r;
  logic                                lock_seen_r;

  // Verification levels
  logic                                verify_start;
  logic                                verify_busy;
  logic           [       LEVEL_W-1:0] verify_level;
  logic                                verify_done;
  logic                                verify_pass;
  logic                                verify_take;
  logic                                verify_acq_load;
  acq_cmd_t                            verify_acq_cmd;
  logic                                verify_abort;
  logic                                verify_gen_load;
  gen_cmd_t                            verify_gen_cmd;
  logic                                verify_detect_start;
  logic           [     NUM_PEAKS-1:0] verify_mask;

  // Command slots
  logic                                acq_load;
  acq_cmd_t                            acq_cmd;
  logic                                abort_req_r;
  logic                                acq_abort;
  logic                                runs_waiting;
  logic                                runs_idle;
  logic                                runs_open;
  gen_cmd_t                            gen_cmd_r;
  logic                                gen_valid_r;
  finger_cmd_t                         finger_cmd_r;
  carrier_cmd_t                        carrier_r;
  dwell_event_t                        event_r;
  /* verilator lint_off UNUSEDSIGNAL */
  acq_result_t                         result_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hand-off timing
  logic           [       GUARD_W-1:0] jump_guard_r;
  logic           [       GUARD_W-1:0] jump_guard_cycles_r;
  logic           [  JUMP_COUNT_W-1:0] jump_length;
  logic           [         GEN_W-1:0] jump_gen_r;

  // Path search
  logic                                path_start;
  logic                                path_enable;
  logic                                path_busy;
  logic           [      THRESH_W-1:0] path_thresh;
  logic                                path_gen_load;
  gen_cmd_t                            path_gen_cmd;
  logic                                path_acq_load;
  acq_cmd_t                            path_acq_cmd;
  logic                                path_abort;
  logic                                path_detect_start;
  logic                                path_handoff_start;
  logic           [        PEAK_W-1:0] path_chosen;
  finger_cmd_t                         path_finger_cmd;
  logic                                path_discard;
  logic                                path_main_set;
  logic                                path_check;
  logic           [      FINGER_W-1:0] path_main;
  logic                                uw_seen_r;
  logic                                uw_search;
  logic           [   NUM_FINGERS-1:0] assigned;
  logic           [        FINGER_W:0] assigned_count;
  logic           [       SLACK_W-1:0] reacq_lead_r;
  logic           [        PEAK_W-1:0] chosen;

  // Sub-units
  logic                                detect_start_r;
  logic           [     NUM_PEAKS-1:0] detect_mask;
  logic           [      THRESH_W-1:0] detect_thresh;
  logic                                detect_flat_check;
  logic                                detect_growth_check;
  logic                                covers_period_r;
  logic           [    ACQ_CELL_W-1:0] round_best_r;
  logic           [    ACQ_CELL_W-1:0] growth_reference_r;
  logic                                detect_eval_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [        PEAK_W-1:0] detect_eval_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                detect_eval_pass;
  logic                                detect_done;
  logic           [     NUM_PEAKS-1:0] detect_pass;
  logic                                detect_best_valid;
  logic           [        PEAK_W-1:0] detect_best;
  logic                                handoff_start_r;
  logic                                handoff_busy;
  logic                                handoff_idle;
  logic                                handoff_ready;
  logic                                handoff_placed;
  logic                                handoff_done;
  logic                                handoff_ok;
  logic           [  CODE_PHASE_W-1:0] handoff_phase;
  logic           [       INDEX_W-1:0] handoff_start_index;
  logic           [        FREQ_W-1:0] handoff_freq;
  logic                                handoff_freq_final;
  logic                                handoff_decided;
  logic signed    [  BIN_OFFSET_W-1:0] handoff_offset;
  logic                                word_issue;
  logic                                word_sent_r;
  logic                                bias_valid;
  logic signed    [       ANGLE_W-1:0] bias;
  logic                                early_pass;
  logic                                detect_start;
  logic                                handoff_start;

  // Search fence after a burst end
  logic                                fence_busy;
  logic                                fence_ready;
  logic           [       INDEX_W-1:0] fence_index;

  // Status summaries
  logic                                any_locked;
  logic                                any_held;
  logic                                path_main_moved;
  logic                                reacq_timeout;
  logic                                tracking;
  logic                                releasing_to_idle;
  logic                                go_idle;
  logic                                go_end;
  logic                                go_lock_loss;
  logic                                go_reacq;
  logic                                go_release;
  logic                                gen_accept;
  logic                                search_done;
  logic                                verify_result;
  logic                                path_done;
  logic                                path_result_hold;
  logic                                path_result_take;
  logic                                refine_cancel;
  logic                                path_pre_load;
  logic signed    [PREAMBLE_GAP_W-1:0] path_pre_lead;
  logic                                path_pre_run;
  logic                                refine_set;
  logic           [        FREQ_W-1:0] refine_freq;
  logic                                refine_restart;
  logic           [               2:0] level_index;
  logic           [       LEVEL_W-1:0] last_level;
  logic                                slack_ok;
  logic           [         SLACK_W:0] slack_left;

  assign tracking = (state_r == CH_TRACK) || (state_r == CH_REACQ);
  assign releasing_to_idle = (step_r == STEP_RELEASE) && (release_target_r == CH_IDLE);
  assign gen_accept = gen_valid_r && i_gen_cmd_ready;
  assign level_index = verify_busy ? 3'(verify_level - LEVEL_W'(1)) : 3'd0;
  assign last_level = (i_cfg.acq_levels == '0) ? LEVEL_W'(1) : i_cfg.acq_levels;

  // Sort the results by run mode
  assign search_done = i_acq_result.done && (i_acq_result.mode == ACQ_RUN_SEARCH);
  assign verify_result = i_acq_result.done && (i_acq_result.mode == ACQ_RUN_VERIFY);
  assign path_done = i_acq_result.done && (i_acq_result.mode == ACQ_RUN_PATH);

  // Watch lock and burst events for the exit of this cycle
  snf_dwell_watch u_watch (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_ctrl.enable),
      .i_state            (state_r),
      .i_releasing        (step_r == STEP_RELEASE),
      .i_releasing_to_idle(releasing_to_idle),
      .i_in_track_steps   (step_r >= STEP_TRACK),
      .i_lock_seen        (lock_seen_r),
      .i_main             (main_r),
      .i_main_moved       (path_main_moved),
      .i_reacq_timeout    (i_cfg.reacq_timeout),
      .i_lock_max         (i_cfg.lock_max),
      .i_finger_status    (i_finger_status),
      .i_burst_event      (i_burst_event),
      .o_any_locked       (any_locked),
      .o_any_held         (any_held),
      .o_go_idle          (go_idle),
      .o_go_end           (go_end),
      .o_go_lock_loss     (go_lock_loss),
      .o_go_reacq         (go_reacq),
      .o_go_release       (go_release),
      .o_reacq_timeout    (reacq_timeout)
  );

  // Start the next path search once the slots are free
  assign path_enable = !go_release && !go_reacq;
  assign path_start = (step_r == STEP_TRACK) && !path_busy && runs_idle && !gen_valid_r;

  // Hand the candidates of a round to the verification levels
  assign verify_start = (step_r == STEP_DETECT) && detect_done && (detect_pass != '0) &&
      (last_level != LEVEL_W'(1)) && !go_release;

  // Share detection, hand-off arithmetic and placement with the path search
  assign detect_start = detect_start_r || path_detect_start || verify_detect_start;
  assign handoff_start = handoff_start_r || path_handoff_start;
  assign chosen = path_busy ? path_chosen : chosen_r;
  assign handoff_idle = !handoff_busy && !handoff_start;
  assign handoff_placed = handoff_ready && !handoff_start;

  // Peak 0 passing at level 1 decides the round before detection ends
  assign early_pass = early_r && (last_level == LEVEL_W'(1)) && detect_eval_valid &&
      (detect_eval_index == chosen_r) && detect_eval_pass;

  // Build the commands for the acquisition slot
  always_comb begin
    acq_load = 1'b0;
    acq_cmd  = '0;
    if (!go_release && !go_reacq) begin
      case (step_r)
        STEP_RUN: begin
          acq_load = runs_idle && !gen_valid_r;
          acq_cmd.mode = ACQ_RUN_SEARCH;
          acq_cmd.dwells = i_cfg.level[0].dwells;
          acq_cmd.stream = 1'b1;
          acq_cmd.new_round = !first_run_r;
          if (fence_busy) acq_load = 1'b0;
          if (fence_ready) begin
            acq_cmd.timed       = 1'b1;
            acq_cmd.start_index = fence_index;
          end
        end
        STEP_DETECT, STEP_VERIFY: begin
          acq_load = verify_acq_load;
          acq_cmd  = verify_acq_cmd;
        end
        STEP_TRACK: begin
          acq_load = path_acq_load;
          acq_cmd  = path_acq_cmd;
        end
        default: begin
        end
      endcase
    end
  end

  assign acq_abort = abort_req_r || verify_abort || go_release || path_abort;

  snf_dwell_fence u_fence (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_index      (i_index),
      .i_segments   (i_cfg.acq_segments),
      .i_clear      (go_idle),
      .i_end        (go_end),
      .i_settled    (step_r == STEP_GEN_RESET),
      .i_taken      ((step_r == STEP_RUN) && acq_load),
      .i_timed      (acq_cmd.timed),
      .i_start_index(acq_cmd.start_index),
      .o_busy       (fence_busy),
      .o_ready      (fence_ready),
      .o_start_index(fence_index)
  );

  snf_dwell_runs u_runs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_load         (acq_load),
      .i_cmd          (acq_cmd),
      .i_abort        (acq_abort),
      .o_waiting      (runs_waiting),
      .o_idle         (runs_idle),
      .o_open         (runs_open),
      .o_acq_cmd      (o_acq_cmd),
      .o_acq_cmd_valid(o_acq_cmd_valid),
      .i_acq_cmd_ready(i_acq_cmd_ready),
      .o_acq_abort    (o_acq_abort),
      .i_acq_result   (i_acq_result)
  );

  // Detection inputs
  always_comb begin
    detect_mask   = '1;
    detect_thresh = i_cfg.level[level_index].thresh;
    if (verify_busy) detect_mask = verify_mask;
    if (path_busy) detect_thresh = path_thresh;
  end

  // Refuse flat cells at level 1 only, where a burst can still be filling the filter
  assign detect_flat_check = !verify_busy && !path_busy && (i_cfg.acq_segments > 5'd1);

  // Refuse growing cells at level 1 when every round holds every code phase
  always_ff @(posedge i_clk) begin
    covers_period_r <= (CODE_PHASE_W + 1)'(i_cfg.acq_window) >= {i_cfg.code_period, 1'b0};
  end

  assign detect_growth_check = detect_flat_check && covers_period_r && !i_cfg.triggered;

  // Keep the strongest cell of the last two rounds of the stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (step_r == STEP_RUN && acq_load)) begin
      round_best_r       <= '0;
      growth_reference_r <= '0;
    end else if (step_r == STEP_WAIT && search_done) begin
      growth_reference_r <= round_best_r;
      round_best_r       <= i_acq_result.peak[0].valid ? i_acq_result.peak[0].energy : '0;
    end
  end

  snf_dwell_detect u_detect (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (detect_start),
      .i_mask        (detect_mask),
      .i_peak        (result_r.peak),
      .i_noise_sum   (result_r.noise_sum),
      .i_thresh      (detect_thresh),
      .i_window      (i_cfg.acq_window),
      .i_flat_check  (detect_flat_check),
      .i_growth_check(detect_growth_check),
      .i_reference   (growth_reference_r),
      .o_eval_valid  (detect_eval_valid),
      .o_eval_index  (detect_eval_index),
      .o_eval_pass   (detect_eval_pass),
      .o_done        (detect_done),
      .o_pass        (detect_pass),
      .o_best_valid  (detect_best_valid),
      .o_best        (detect_best)
  );

  // Size the REACQ lead on the assigned fingers
  always_comb begin
    assigned_count = '0;
    for (int f = 0; f < NUM_FINGERS; f++) begin
      assigned_count = assigned_count + (FINGER_W + 1)'(assigned[f]);
    end
  end

  always_ff @(posedge i_clk) begin
    reacq_lead_r <= SLACK_W'(REACQ_LEAD_BASE) +
        (SLACK_W'(assigned_count) << $clog2(REACQ_LEAD_STEP));
  end

  snf_dwell_handoff u_handoff (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(handoff_start),
      .i_ref_phase(result_r.ref_phase),
      .i_dwell_start(result_r.dwell_start),
      .i_offset(result_r.peak[chosen].location.offset),
      .i_bin(result_r.peak[chosen].location.bin),
      .i_energy_below(result_r.peak[chosen].energy_below),
      .i_energy(result_r.peak[chosen].energy),
      .i_energy_above(result_r.peak[chosen].energy_above),
      .i_paced(!path_busy),
      .i_lead((state_r == CH_REACQ || path_check) ? reacq_lead_r : SLACK_W'(PATH_LEAD)),
      .i_arm((state_r == CH_REACQ || path_check) ? SLACK_W'(REACQ_ARM) : SLACK_W'(PATH_ARM)),
      .i_index(i_index),
      .i_segments(i_cfg.acq_segments),
      .i_period(i_cfg.code_period),
      .i_centre(i_cfg.search_centre),
      .i_stored(i_cfg.stored_code),
      .i_degree(i_cfg.lfsr_degree),
      .i_dump_chips(i_cfg.dump_chips),
      .o_busy(handoff_busy),
      .o_ready(handoff_ready),
      .o_done(handoff_done),
      .o_ok(handoff_ok),
      .o_decided(handoff_decided),
      .o_phase(handoff_phase),
      .o_start_index(handoff_start_index),
      .o_freq(handoff_freq),
      .o_freq_final(handoff_freq_final),
      .o_freq_offset(handoff_offset),
      .o_slack_ok(slack_ok),
      .o_slack_left(slack_left)
  );

  // Check the carrier word on the whole cell of the preamble run
  assign refine_cancel = go_release || i_burst_event.uw_found ||
      !(tracking || state_r == CH_HANDOFF);

  snf_dwell_refine #(
      .GAP_W(PREAMBLE_GAP_W)
  ) u_refine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_arm         ((step_r == STEP_HANDOFF_CARRIER) && handoff_freq_final && word_sent_r),
      .i_energy      (result_r.peak[chosen_r].energy),
      .i_noise       (result_r.noise_sum),
      .i_cancel      (refine_cancel),
      .i_short_window(!covers_period_r && !i_cfg.triggered),
      .i_fll_running (i_fll_running),
      .i_load        (path_pre_load),
      .i_lead        (path_pre_lead),
      .i_done        (path_done),
      .i_preamble    (path_pre_run),
      .i_cell        (i_acq_result.centre),
      .i_strongest   (i_acq_result.strongest),
      .i_run_noise   (i_acq_result.noise_sum),
      .i_index_low   (i_index[0]),
      .i_freq        (i_freq),
      .i_centre      (i_cfg.search_centre),
      .i_half_window (i_cfg.acq_window[OFFSET_W:1]),
      .i_segments    (i_cfg.acq_segments),
      .o_set_valid   (refine_set),
      .o_set_freq    (refine_freq),
      .o_set_restart (refine_restart)
  );

  snf_dwell_verify u_verify (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_index       (i_index),
      .i_acq_epoch   (i_code[GEN_ACQ].epoch),
      .i_start       (verify_start),
      .i_pass        (detect_pass),
      .i_release     (go_release),
      .o_busy        (verify_busy),
      .o_level       (verify_level),
      .o_done        (verify_done),
      .o_pass        (verify_pass),
      .i_result      (result_r),
      .i_search_done (search_done),
      .i_verify_done (verify_result),
      .o_take        (verify_take),
      .i_runs_waiting(runs_waiting),
      .i_runs_idle   (runs_idle),
      .i_runs_open   (runs_open),
      .o_acq_load    (verify_acq_load),
      .o_acq_cmd     (verify_acq_cmd),
      .o_abort       (verify_abort),
      .i_gen_busy    (gen_valid_r),
      .i_gen_accept  (gen_accept),
      .o_gen_load    (verify_gen_load),
      .o_gen_cmd     (verify_gen_cmd),
      .o_detect_start(verify_detect_start),
      .o_mask        (verify_mask),
      .i_detect_done (detect_done),
      .i_detect_pass (detect_pass)
  );

  // Note the unique word of the open burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_burst_event.in_burst) uw_seen_r <= 1'b0;
    else if (i_burst_event.uw_found) uw_seen_r <= 1'b1;
  end

  assign uw_search = i_burst_event.in_burst && !i_burst_event.uw_found && !uw_seen_r;

  snf_dwell_path #(
      .SLACK_W(SLACK_W)
  ) u_path (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (i_cfg),
      .i_index              (i_index),
      .i_reacq              (state_r == CH_REACQ),
      .i_reacq_entry        (go_reacq),
      .i_ending             (i_burst_event.ending),
      .i_sym_phase          (i_sym_phase),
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
      .o_acq_abort          (path_abort),
      .i_run_done           (path_done),
      .o_result_hold        (path_result_hold),
      .o_result_take        (path_result_take),
      .o_thresh             (path_thresh),
      .o_detect_start       (path_detect_start),
      .i_detect_done        (detect_done),
      .i_detect_pass        (detect_pass),
      .i_peak               (result_r.peak),
      .o_handoff_start      (path_handoff_start),
      .o_chosen             (path_chosen),
      .i_handoff_done       (handoff_done),
      .i_handoff_ok         (handoff_ok),
      .i_handoff_phase      (handoff_phase),
      .i_handoff_start_index(handoff_start_index),
      .i_slack_ok           (slack_ok),
      .i_slack_left         (slack_left),
      .i_code               (i_code),
      .i_finger_status      (i_finger_status),
      .i_finger_cmd         (o_finger_cmd),
      .o_finger_cmd         (path_finger_cmd),
      .i_main               (main_r),
      .i_uw_search          (uw_search),
      .o_main_set           (path_main_set),
      .o_main               (path_main),
      .o_discard            (path_discard),
      .o_pre_load           (path_pre_load),
      .o_pre_lead           (path_pre_lead),
      .o_pre_run            (path_pre_run),
      .o_assigned           (assigned),
      .o_check              (path_check),
      .o_erase              (o_erase),
      .o_stamp_hold         (o_stamp_hold),
      .o_main_moved         (path_main_moved)
  );

  // Set the carrier word as soon as the candidate is kept and its fraction is in
  // The finger's lead counts on this, so the word does not wait for the jump or the assignment.
  assign word_issue = (state_r == CH_HANDOFF) && !word_sent_r && !go_release && (step_r inside {
      STEP_HANDOFF_CALC, STEP_HANDOFF_ISSUE, STEP_HANDOFF_JUMP, STEP_HANDOFF_ASSIGN,
      STEP_HANDOFF_CARRIER}) && handoff_decided && handoff_ok && handoff_freq_final &&
      !handoff_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != CH_HANDOFF) word_sent_r <= 1'b0;
    else if (word_issue) word_sent_r <= 1'b1;
  end

  // Correct the FLL for the chips finger 0 takes before the new word
  snf_dwell_bias u_bias (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word      (word_issue),
      .i_offset    (handoff_offset),
      .i_index_low (i_index[15:0]),
      .i_assign    (step_r == STEP_HANDOFF_ASSIGN),
      .i_start_low (handoff_start_index[15:0]),
      .i_dump_chips(i_cfg.dump_chips),
      .i_cancel    (go_release || !(tracking || state_r == CH_HANDOFF)),
      .o_valid     (bias_valid),
      .o_bias      (bias)
  );

  // Guard a generator for the length of its jump
  assign jump_length = jump_cycles(i_cfg.stored_code, i_cfg.lfsr_degree, i_cfg.code_period);

  always_ff @(posedge i_clk) begin
    jump_guard_cycles_r <= GUARD_W'(jump_length) + GUARD_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= CH_IDLE;
      step_r           <= STEP_IDLE;
      release_target_r <= CH_IDLE;
      release_count_r  <= '0;
      settle_r         <= '0;
      first_run_r      <= 1'b1;
      chosen_r         <= '0;
      early_r          <= 1'b0;
      main_r           <= '0;
      lock_seen_r      <= 1'b0;
      abort_req_r      <= 1'b0;
      gen_cmd_r        <= '0;
      gen_valid_r      <= 1'b0;
      finger_cmd_r     <= '0;
      carrier_r        <= '0;
      event_r          <= '0;
      detect_start_r   <= 1'b0;
      handoff_start_r  <= 1'b0;
      jump_guard_r     <= '0;
      jump_gen_r       <= '0;
    end else begin
      finger_cmd_r    <= '0;
      carrier_r       <= '0;
      event_r         <= '0;
      abort_req_r     <= 1'b0;
      detect_start_r  <= 1'b0;
      handoff_start_r <= 1'b0;

      // Retire accepted generator commands
      if (gen_accept) begin
        gen_valid_r <= 1'b0;
        if (gen_cmd_r.op == GEN_JUMP) begin
          jump_guard_r <= jump_guard_cycles_r;
          jump_gen_r   <= gen_cmd_r.gen;
        end
      end else if (jump_guard_r != '0) begin
        jump_guard_r <= jump_guard_r - 1'b1;
      end

      // Keep the result the current step waits for
      // A path result that comes while the run before is weighed is taken later from the engine.
      if ((step_r == STEP_WAIT && search_done) || verify_take ||
          (path_busy && path_done && !path_result_hold) || path_result_take) begin
        result_r <= i_acq_result;
      end

      // Count false alarms as verification drops them
      if (state_r == CH_VERIFY && detect_eval_valid && !detect_eval_pass) begin
        event_r.false_alarm <= 1'b1;
      end

      // Track lock and the REACQ timeout
      if (tracking && any_locked) lock_seen_r <= 1'b1;
      if (reacq_timeout) event_r.reacq_timeout <= 1'b1;
      if (state_r == CH_REACQ && any_held && step_r != STEP_RELEASE) state_r <= CH_TRACK;

      if (go_release) begin
        // Stop the runs and release every finger
        step_r                     <= STEP_RELEASE;
        release_target_r           <= go_idle ? CH_IDLE : CH_SEARCH;
        release_count_r            <= FINGER_W'(1);
        finger_cmd_r.release_valid <= 1'b1;
        finger_cmd_r.finger        <= '0;
        carrier_r.restore          <= 1'b1;
        event_r.lock_loss          <= go_lock_loss;

        // Enter SEARCH with the first release to keep the guard time. The search run waits for
        // the last release and the settle step.
        if (!go_idle) begin
          state_r          <= CH_SEARCH;
          event_r.boundary <= 1'b1;
        end
      end else if (go_reacq) begin
        state_r       <= CH_REACQ;
        event_r.reacq <= 1'b1;
      end else begin
        if (word_issue) begin
          carrier_r.set_valid <= 1'b1;
          carrier_r.set_freq  <= handoff_freq;
        end

        case (step_r)
          STEP_IDLE: begin
            if (i_ctrl.enable) begin
              state_r          <= CH_SEARCH;
              step_r           <= STEP_SETTLE;
              settle_r         <= SETTLE_W'(CFG_SETTLE - 1);
              first_run_r      <= 1'b1;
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
                step_r      <= STEP_SETTLE;
                settle_r    <= SETTLE_W'(CFG_SETTLE - 1);
                first_run_r <= 1'b1;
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
            // Start the search once the generator reset is taken and every run has stopped
            if (acq_load) begin
              first_run_r <= 1'b0;
              step_r      <= STEP_WAIT;
            end
          end

          STEP_WAIT: begin
            // Start the hand-off arithmetic on the strongest peak while detection runs
            // The peak list is sorted, so peak 0 is the one handed off whenever it passes.
            if (search_done) begin
              detect_start_r <= 1'b1;
              step_r         <= STEP_DETECT;
              early_r        <= 1'b0;
              if (last_level == LEVEL_W'(1) && handoff_idle && !path_busy) begin
                chosen_r        <= '0;
                early_r         <= 1'b1;
                handoff_start_r <= 1'b1;
              end
            end
          end

          STEP_DETECT: begin
            if (early_pass) begin
              // Hand off peak 0 on its own verdict
              abort_req_r <= 1'b1;
              state_r     <= CH_HANDOFF;
              step_r      <= STEP_HANDOFF_CALC;
            end else if (detect_done) begin
              if (detect_pass == '0) begin
                // Let the stream run on unless a configuration waits for a boundary
                if (!i_cfg_pending) begin
                  step_r <= STEP_WAIT;
                end else begin
                  abort_req_r      <= 1'b1;
                  first_run_r      <= 1'b1;
                  step_r           <= STEP_SETTLE;
                  settle_r         <= SETTLE_W'(CFG_SETTLE - 1);
                  event_r.boundary <= 1'b1;
                end
              end else if (last_level == LEVEL_W'(1)) begin
                // Start over on the peak that detection chose, peak 0 having failed
                abort_req_r <= 1'b1;
                state_r     <= CH_HANDOFF;
                step_r      <= STEP_HANDOFF_RETRY;
                early_r     <= 1'b0;
              end else begin
                state_r <= CH_VERIFY;
                step_r  <= STEP_VERIFY;
              end
            end
          end

          STEP_VERIFY: begin
            // Hand off the strongest candidate of the last level, or search again
            if (verify_gen_load) begin
              gen_valid_r <= 1'b1;
              gen_cmd_r   <= verify_gen_cmd;
            end
            if (verify_done) begin
              if (verify_pass) begin
                state_r         <= CH_HANDOFF;
                step_r          <= STEP_HANDOFF_CALC;
                chosen_r        <= detect_best;
                handoff_start_r <= 1'b1;
              end else begin
                state_r          <= CH_SEARCH;
                step_r           <= STEP_SETTLE;
                settle_r         <= SETTLE_W'(CFG_SETTLE - 1);
                first_run_r      <= 1'b1;
                event_r.boundary <= 1'b1;
              end
            end
          end

          STEP_HANDOFF_CALC: begin
            if (handoff_placed) begin
              if (handoff_ok) begin
                step_r <= STEP_HANDOFF_ISSUE;
              end else begin
                // A hand-off computed again can drop its candidate after the word went out
                state_r           <= CH_SEARCH;
                step_r            <= STEP_SETTLE;
                settle_r          <= SETTLE_W'(CFG_SETTLE - 1);
                first_run_r       <= 1'b1;
                event_r.boundary  <= 1'b1;
                carrier_r.restore <= word_sent_r;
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
            // Wait out a late jump and an early arithmetic on another peak
            // A jump left running would hold the next one and make it late again.
            if (jump_guard_r == '0 && handoff_idle) begin
              step_r          <= STEP_HANDOFF_CALC;
              handoff_start_r <= 1'b1;
              if (!early_r) chosen_r <= detect_best;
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
            if (handoff_freq_final && word_sent_r) step_r <= STEP_HANDOFF_FLL;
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
            // Take the generator slot and the main finger as the path search asks
            if (path_gen_load) begin
              gen_valid_r <= 1'b1;
              gen_cmd_r   <= path_gen_cmd;
            end
            if (path_main_set) main_r <= path_main;
          end

          default: step_r <= STEP_IDLE;
        endcase
      end

      // Start the AFC once the unique word is found
      if (tracking && i_burst_event.uw_found) carrier_r.afc_start <= 1'b1;

      // Pass the bias of the first dump to the FLL
      if (tracking && bias_valid && !go_release) begin
        carrier_r.fll_bias_valid <= 1'b1;
        carrier_r.fll_bias       <= bias;
      end
    end
  end

  assign o_gen_cmd       = gen_cmd_r;
  assign o_gen_cmd_valid = gen_valid_r;
  assign o_finger_cmd    = finger_cmd_r | path_finger_cmd;

  always_comb begin
    o_carrier_cmd = carrier_r;
    o_carrier_cmd.discard = carrier_r.discard || path_discard;
    // Set a checked word, and restart the FLL from it after a part-filled hand-off
    if (refine_set) begin
      o_carrier_cmd.set_valid = 1'b1;
      o_carrier_cmd.set_freq  = refine_freq;
      o_carrier_cmd.fll_start = refine_restart;
    end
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

  a_verify_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      verify_acq_load || verify_gen_load |-> step_r inside {STEP_DETECT, STEP_VERIFY})
  else $error("snf_dwell: verification command in step %0d is not forwarded", step_r);

  a_fence_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_RUN && acq_load |-> !fence_busy)
  else $error("snf_dwell: search command before the fence was added");

  a_one_slot_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) path_acq_load |-> step_r == STEP_TRACK)
  else $error("snf_dwell: path run requested outside tracking");
`endif

endmodule
