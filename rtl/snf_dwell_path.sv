// Path search and finger assignment

module snf_dwell_path
  import snf_pkg::*;
#(
    parameter  int SLACK_W = 16,
    localparam int PEAK_W  = $clog2(NUM_PEAKS)
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [INDEX_W-1:0] i_index,
    input logic i_reacq,
    input logic i_reacq_entry,
    input logic i_ending,
    input logic i_sym_phase,

    // Sequencing from the channel state machine
    input  logic i_start,
    input  logic i_enable,
    input  logic i_release,
    input  logic i_handoff_assign,
    output logic o_busy,

    // Command slots
    input  logic     i_gen_busy,
    input  logic     i_gen_accept,
    output logic     o_gen_load,
    output gen_cmd_t o_gen_cmd,
    output logic     o_acq_load,
    output acq_cmd_t o_acq_cmd,
    output logic     o_acq_abort,
    input  logic     i_run_done,
    output logic     o_result_hold,
    output logic     o_result_take,

    // Threshold of the path run's detection
    output logic [THRESH_W-1:0] o_thresh,

    // Shared detection and hand-off arithmetic
    output logic                     o_detect_start,
    input  logic                     i_detect_done,
    input  logic  [   NUM_PEAKS-1:0] i_detect_pass,
    input  peak_t [   NUM_PEAKS-1:0] i_peak,
    output logic                     o_handoff_start,
    output logic  [      PEAK_W-1:0] o_chosen,
    input  logic                     i_handoff_done,
    input  logic                     i_handoff_ok,
    input  logic  [CODE_PHASE_W-1:0] i_handoff_phase,
    input  logic  [     INDEX_W-1:0] i_handoff_start_index,
    input  logic                     i_slack_ok,
    input  logic  [       SLACK_W:0] i_slack_left,

    // Code generators and fingers
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_chip_t     [   NUM_GENS-1:0] i_code,
    /* verilator lint_on UNUSEDSIGNAL */
    input  finger_status_t [NUM_FINGERS-1:0] i_finger_status,
    /* verilator lint_off UNUSEDSIGNAL */
    input  finger_cmd_t                      i_finger_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output finger_cmd_t                      o_finger_cmd,
    input  logic           [   FINGER_W-1:0] i_main,
    input  logic                             i_uw_search,
    output logic                             o_main_set,
    output logic           [   FINGER_W-1:0] o_main,
    output logic                             o_discard,
    output logic                             o_pre_load,
    output logic signed    [    SLACK_W+3:0] o_pre_lead,
    output logic                             o_pre_run,
    output logic           [NUM_FINGERS-1:0] o_assigned,
    output logic                             o_check,
    output logic                             o_erase,
    output logic                             o_stamp_hold,
    output logic                             o_main_moved
);

  localparam int DELAY_W = 32;
  localparam int SLEW_W = CODE_PHASE_W + 1;
  localparam int SLEW_MARGIN = 64;
  // Main finger symbols that stay erased after a fade check stops erasing
  localparam int ERASE_TAIL = 4;
  localparam int TAIL_W = $clog2(ERASE_TAIL + 1);
  // Reach of a finger's side lobes, 1.75 chips in 1/128 chip. The pulse gives every path a side
  // lobe 1.5 chips either side (about -16 dB with a roll-off of 0.35), which a long path run would
  // otherwise take for a path. A candidate there is refused only when the run shows a cell at
  // least as strong as the candidate within half a chip of the finger. Otherwise the finger is on
  // the flank of the candidate's path, as after a path moves in a fade.
  localparam logic signed [DELAY_W-1:0] SIDE_LOBE = DELAY_W'(224);
  localparam int CELL_W = OFFSET_W + 2;
  // Offsets either side of a finger's own cell, half a chip
  localparam logic signed [CELL_W-1:0] FINGER_CELL_SPAN = CELL_W'(1);
  localparam logic signed [DELAY_W-1:0] HALF_CHIP = DELAY_W'(64);
  // Cycles for the placement to compare its start with the index
  localparam int COMPARE_CYCLES = 3;
  // Cycles of the longest generator jump, plus one
  localparam int JUMP_CYCLES = 129;
  // Samples a preamble run is planned ahead, for the long start, the slew and the steps around it
  localparam int PREAMBLE_LEAD = 656;
  // Longest extra move of a preamble run, in chips
  localparam int PREAMBLE_MOVE_MAX = 1023;
  // Shortest lead of a preamble run when it is presented, in samples
  localparam int PREAMBLE_HOLD = 584;
  localparam int GAP_W = SLACK_W + 4;
  localparam int REF_W = 12;
  localparam int PAIRS = NUM_FINGERS * (NUM_FINGERS - 1) / 2;
  localparam int PAIR_W = $clog2(PAIRS + 1);
  localparam int PULSE_COUNT = 7;
  // Offsets either side of N/2 that still count as the main path's cell, one chip
  localparam int MAIN_CELL_SPAN = 2;
  // Offsets either side of N/2 that a fade check weighs against the main finger's own cell
  localparam int LOBE_CELL_SPAN = 3;
  // Low bits of the sample indices that date a run against the opening of a fade check
  localparam int RUN_AGE_W = 32;
  localparam int SEGMENT_SAMPLE_SHIFT = $clog2(ACQ_SEGMENT_CHIPS) + 1;
  // Samples from the last dwell's start until the engine has loaded the reference of the dwell
  // that would follow it, the last use of GEN_ACQ in a run with a symbol in every segment
  localparam int AHEAD_FREE = 48;
  // Samples before a run's end at which the next run can be placed. The placement keeps 832
  // samples of lead and the present needs 584 after the result and its detection.
  localparam int AHEAD_EARLY = 160;

  typedef enum logic [4:0] {
    STEP_IDLE,
    STEP_COPY,
    STEP_READ,
    STEP_AIM,
    STEP_SLEW,
    STEP_JUMP,
    STEP_SLEW_WAIT,
    STEP_SLEWING,
    STEP_HOLD,
    STEP_WAIT,
    STEP_DETECT,
    STEP_NEXT,
    STEP_CALC,
    STEP_COMPARE,
    STEP_COMPARE_WAIT,
    STEP_DECIDE,
    STEP_ASSIGN_COPY,
    STEP_ASSIGN_READ,
    STEP_ASSIGN_SLEW_CALC,
    STEP_ASSIGN_SLEW,
    STEP_ASSIGN_FINGER,
    STEP_PAIR_NEXT,
    STEP_PAIR_WAIT,
    STEP_PRE_COPY,
    STEP_PRE_READ,
    STEP_PRE_SHORT,
    STEP_PRE_DEFICIT,
    STEP_PRE_PLAN,
    STEP_PRE_SLEW,
    STEP_PRE_ACCEPT,
    STEP_PRE_SETTLE,
    STEP_PRE_HOLD
  } step_e;

  // Sequencer
  step_e                                            step_r;
  logic        [ NUM_FINGERS-1:0]                   assigned_r;
  logic        [    FINGER_W-1:0]                   main_r;
  logic                                             main_set;
  logic        [      PEAK_W-1:0]                   chosen_r;
  gen_cmd_t                                         gen_cmd;
  logic                                             gen_load;
  acq_cmd_t                                         acq_cmd;
  logic                                             acq_load;
  finger_cmd_t                                      finger_cmd_r;
  logic                                             discard_r;
  logic                                             detect_start_r;
  logic                                             handoff_start_r;

  // Fingers as seen by the path search
  logic        [ NUM_FINGERS-1:0][     INDEX_W-1:0] snap_index;
  logic        [ NUM_FINGERS-1:0][      FINE_W-1:0] snap_fine;
  logic        [ NUM_FINGERS-1:0][CODE_PHASE_W-1:0] snap_phase;
  logic        [   NUM_PEAKS-1:0]                   path_pass_r;
  logic        [      PEAK_W-1:0]                   path_next_r;
  logic        [    FINGER_W-1:0]                   compare_finger_r;
  logic                                             compare_done_r;
  logic                                             near_r;
  logic                                             main_near_r;
  logic                                             strong_r;
  logic                                             within_r;
  logic signed [     DELAY_W-1:0]                   main_delay_r;
  logic        [    FINGER_W-1:0]                   target_r;
  logic        [CODE_PHASE_W-1:0]                   copy_phase_r;
  logic        [     INDEX_W-1:0]                   main_index_r;
  logic        [      FINE_W-1:0]                   main_fine_r;
  logic        [CODE_PHASE_W-1:0]                   main_phase_r;
  logic        [      PAIR_W-1:0]                   pair_r;

  // Start of a path run
  logic        [        SF_W-1:0]                   copy_chip_r;
  logic                                             aim_start_r;
  logic                                             aim_done;
  logic                                             aim_ok;
  logic        [CODE_PHASE_W-1:0]                   aim_slew;
  logic                                             aim_jump;
  logic        [CODE_PHASE_W-1:0]                   aim_jump_phase;
  logic                                             copy_kept;
  logic        [    FINGER_W-1:0]                   watch_finger_r;
  logic                                             watch_valid_r;
  logic        [CODE_PHASE_W-1:0]                   watch_phase_r;
  logic        [        SF_W-1:0]                   watch_chip_r;
  logic                                             watch_moved_r;
  logic                                             watch_step;
  logic                                             sym_phase_r;
  logic        [     INDEX_W-1:0]                   aim_start_index;
  logic                                             aim_in_time;
  logic        [CODE_PHASE_W-1:0]                   settle_r;
  logic        [ACQ_DWELLS_W-1:0]                   span_dwells;
  logic        [    THRESH_W-1:0]                   span_thresh;
  logic        [ACQ_DWELLS_W-1:0]                   reacq_dwells;
  logic        [    THRESH_W-1:0]                   reacq_thresh;
  logic                                             reacq_run_r;
  logic                                             restart;
  logic                                             present_ok;
  acq_cmd_t                                         path_cmd;

  // Next REACQ run, placed while the open one runs
  logic                                             reacq_slots;
  logic        [   RUN_AGE_W-1:0]                   ahead_span;
  logic        [   RUN_AGE_W-1:0]                   ahead_span_r;
  logic                                             ahead_later;
  logic                                             ahead_aged;
  logic        [   RUN_AGE_W-1:0]                   ahead_early_r;
  logic        [   RUN_AGE_W-1:0]                   ahead_quarter_r;
  logic        [   RUN_AGE_W-1:0]                   ahead_back_r;
  logic        [   RUN_AGE_W-1:0]                   ahead_free_r;
  logic        [   RUN_AGE_W-1:0]                   ahead_point_r;
  logic        [   RUN_AGE_W-1:0]                   ahead_start_r;
  logic        [   RUN_AGE_W-1:0]                   ahead_age_r;
  logic                                             ahead_load_r;
  logic                                             ahead_reached_r;
  logic                                             ahead_due;
  logic                                             ahead_r;
  logic                                             ahead_tried_r;
  logic                                             ahead_done_r;
  logic                                             ahead_ready_r;
  logic                                             next_open_r;
  logic                                             next_done_r;
  logic                                             pairs_done;
  logic                                             late_result;

  // Preamble run
  logic                                             pre_due_r;
  logic                                             pre_run_r;
  logic        [     INDEX_W-1:0]                   pre_first_r;
  logic        [CODE_PHASE_W-1:0]                   pre_phase_r;
  logic signed [       GAP_W-1:0]                   pre_gap_r;
  logic signed [       GAP_W-1:0]                   pre_short_r;
  logic signed [       GAP_W-1:0]                   pre_deficit_r;
  logic        [CODE_PHASE_W-1:0]                   pre_move_r;
  logic signed [       GAP_W-1:0]                   pre_offset_r;
  logic signed [       GAP_W-1:0]                   pre_lead_r;
  logic                                             pre_add_low_r;
  logic                                             pre_add_high_r;
  logic        [     INDEX_W-1:0]                   pre_start_index;
  logic        [       REF_W-1:0]                   ref_samples_r;
  logic                                             pre_fits_r;

  // Sub-units
  logic                                             compare_start_r;
  logic        [     INDEX_W-1:0]                   compare_cand_index;
  logic        [      FINE_W-1:0]                   compare_cand_fine;
  logic        [CODE_PHASE_W-1:0]                   compare_cand_phase;
  logic        [    FINGER_W-1:0]                   compare_ref;
  logic        [             5:0]                   compare_window;
  logic                                             compare_done;
  logic signed [     DELAY_W-1:0]                   compare_delay;
  logic                                             compare_far;
  logic                                             compare_near;
  logic                                             compare_side;
  logic                                             side_r;
  logic signed [      CELL_W-1:0]                   side_cell_r;
  logic        [   NUM_PEAKS-1:0]                   stronger_r;
  logic        [   NUM_PEAKS-1:0]                   half_r;
  logic                                             side_held;
  logic                                             side_half;
  logic signed [      CELL_W-1:0]                   side_distance       [NUM_PEAKS];
  logic                                             compare_on;
  logic                                             compare_within;
  logic                                             slew_start_r;
  logic                                             slew_done;
  logic                                             slew_ok;
  logic signed [      SLEW_W-1:0]                   slew;
  logic        [       SLACK_W:0]                   slew_need_r;
  logic                                             slew_slack_ok;
  logic                                             path_found;
  logic        [      PEAK_W-1:0]                   path_found_index;
  logic                                             compare_found;
  logic        [    FINGER_W-1:0]                   compare_found_index;
  logic                                             free_found;
  logic        [    FINGER_W-1:0]                   free_index;
  logic                                             evict_found;
  logic        [    FINGER_W-1:0]                   evict_index;
  logic        [    FINGER_W-1:0]                   pair_low;
  logic        [    FINGER_W-1:0]                   pair_high;
  logic        [    FINGER_W-1:0]                   weaker;
  logic        [    FINGER_W-1:0]                   strongest;

  // Main role for a stronger path of the preamble run
  logic        [    OFFSET_W-1:0]                   main_offset;
  logic        [      OFFSET_W:0]                   main_low_r;
  logic        [      OFFSET_W:0]                   main_high_r;
  logic        [   NUM_PEAKS-1:0]                   main_near_peak_r;
  logic        [  ACQ_CELL_W-1:0]                   main_cell;
  logic        [  ACQ_CELL_W-1:0]                   main_cell_r;
  logic                                             promote_r;
  logic        [    FINGER_W-1:0]                   promote_finger_r;
  logic                                             promote_take;

  // Fade check of the main finger
  logic                                             main_held;
  logic                                             main_held_r;
  logic        [    FINGER_W-1:0]                   held_finger_r;
  logic                                             main_faded;
  logic        [             7:0]                   fade_fall_r;
  logic        [             7:0]                   count_last_r;
  logic        [             7:0]                   fall_run_r;
  logic                                             faint_fall;
  logic                                             check_reacq_r;
  logic                                             check_set;
  logic                                             check_r;
  logic                                             faded_r;
  logic                                             short_run;
  logic        [      OFFSET_W:0]                   own_low_r;
  logic        [      OFFSET_W:0]                   own_high_r;
  logic        [      OFFSET_W:0]                   lobe_low_r;
  logic        [      OFFSET_W:0]                   lobe_high_r;
  logic        [   NUM_PEAKS-1:0]                   own_peak_r;
  logic        [   NUM_PEAKS-1:0]                   lobe_peak_r;
  logic        [   NUM_PEAKS-1:0]                   own_first;
  logic        [   NUM_PEAKS-1:0]                   own_first_r;
  logic        [  ACQ_CELL_W-1:0]                   own_cell;
  logic        [  ACQ_CELL_W-1:0]                   own_cell_r;
  logic        [  ACQ_CELL_W-1:0]                   own_kept_r;
  logic        [   NUM_PEAKS-1:0]                   own_first_kept_r;
  logic                                             own_chosen_r;
  logic                                             own_far_r;
  logic                                             far_cand_r;
  logic                                             far_near_r;
  logic                                             far_now;
  logic        [   NUM_PEAKS-1:0]                   lobe_over_r;
  logic                                             own_pass;
  logic                                             check_clear;
  logic                                             flank_r;
  logic                                             flank_pair;
  logic                                             strong_cand;
  logic                                             stale_cand;
  logic                                             fresh_kept_r;
  logic                                             weighing;
  logic        [    FINGER_W-1:0]                   flank_finger_r;
  logic                                             strong_any_r;
  logic        [ NUM_FINGERS-1:0]                   finger_held_r;
  logic                                             holder_r;
  logic        [    FINGER_W-1:0]                   holder_finger_r;
  logic                                             pulled_r;
  logic                                             held_close_r;
  logic                                             close_kept_r;
  logic                                             flank_cand_r;
  logic                                             flank_take;
  logic                                             flank_moved_r;
  logic                                             move_open_r;
  logic                                             move_took_r;
  logic                                             moved_r;
  logic        [    FINGER_W-1:0]                   moved_finger_r;
  logic        [      TAIL_W-1:0]                   tail_r;
  logic        [   RUN_AGE_W-1:0]                   open_index_r;
  logic        [             1:0]                   open_settle_r;
  logic        [   RUN_AGE_W-1:0]                   run_start_r;
  logic        [   RUN_AGE_W-1:0]                   run_reach_r;
  logic signed [   RUN_AGE_W-1:0]                   run_lead_r;
  logic                                             run_fresh_r;
  logic                                             run_fresh;
  logic                                             check_verdict;
  logic                                             stale_pass;

  // Done pulses, kept over a cycle in which the search is held
  logic                                             held;
  logic        [ PULSE_COUNT-1:0]                   pulse;
  logic        [ PULSE_COUNT-1:0]                   pulse_held_r;
  logic                                             accept_seen;
  logic                                             run_done_seen;
  logic                                             detect_done_seen;
  logic                                             handoff_done_seen;
  logic                                             aim_done_seen;
  logic                                             compare_done_seen;
  logic                                             slew_done_seen;
  logic                                             compare_taken;

  // Check the slack when a slew is accepted
  assign slew_slack_ok = i_slack_ok && (i_slack_left >= slew_need_r);

  always_ff @(posedge i_clk) begin
    if (slew_done) slew_need_r <= (SLACK_W + 1)'(slew >>> 1) + (SLACK_W + 1)'(SLEW_MARGIN + 1);
  end

  // Place the run on a symbol of the main path
  snf_dwell_aim u_aim (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (aim_start_r),
      .i_verify     (1'b0),
      .i_copy_phase (copy_phase_r),
      .i_copy_chip  (copy_chip_r),
      .i_main_index (main_index_r),
      .i_main_phase (main_phase_r),
      .i_index      (i_index),
      .i_sf         (i_cfg.sf),
      .i_period     (i_cfg.code_period),
      .i_segments   (i_cfg.acq_segments),
      .i_window     (i_cfg.acq_window),
      .o_done       (aim_done),
      .o_ok         (aim_ok),
      .o_slew       (aim_slew),
      .o_jump       (aim_jump),
      .o_jump_phase (aim_jump_phase),
      .o_start_index(aim_start_index),
      .o_in_time    (aim_in_time)
  );

  // Accumulate enough symbols for a short reference
  snf_dwell_span u_span (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sf          (i_cfg.sf),
      .i_segments    (i_cfg.acq_segments),
      .i_window      (i_cfg.acq_window),
      .i_thresh      (i_cfg.path_thresh),
      .o_dwells      (span_dwells),
      .o_thresh      (span_thresh),
      .o_reacq_dwells(reacq_dwells),
      .o_reacq_thresh(reacq_thresh),
      .o_slots       (reacq_slots)
  );

  // Find the sample from which the next REACQ run can be placed
  // GEN_ACQ is free once the engine has loaded the reference of the dwell after the last one, which
  // it does at the last dwell's start in a run with a symbol in every segment. The other reference
  // skips chips between dwells, so its runs are placed after their result.
  always_comb begin
    ahead_span = '0;
    for (int b = 0; b < ACQ_DWELLS_W; b++) begin
      if (reacq_dwells[b]) ahead_span = RUN_AGE_W'(i_cfg.acq_window) << b;
    end
  end

  assign ahead_later = $signed(ahead_early_r) > $signed(ahead_free_r);

  always_ff @(posedge i_clk) begin
    ahead_span_r    <= ahead_span;
    ahead_quarter_r <= (RUN_AGE_W'(i_cfg.acq_window) >> 2) + RUN_AGE_W'(AHEAD_FREE);
    ahead_back_r    <= RUN_AGE_W'(i_cfg.acq_window) - ahead_quarter_r;
    ahead_free_r    <= ahead_span_r - ahead_back_r;
    ahead_early_r   <= ahead_span_r - RUN_AGE_W'(AHEAD_EARLY);
    ahead_point_r   <= ahead_later ? ahead_early_r : ahead_free_r;
  end

  // Compare the open run's age with that sample
  // The compare is ignored for two cycles after a run is presented, while it still dates the run
  // before.
  assign ahead_aged = $signed(ahead_age_r) >= $signed(ahead_point_r);

  always_ff @(posedge i_clk) begin
    if (acq_load) ahead_start_r <= acq_cmd.start_index[RUN_AGE_W-1:0];
    ahead_load_r    <= acq_load;
    ahead_age_r     <= i_index[RUN_AGE_W-1:0] - ahead_start_r;
    ahead_reached_r <= ahead_aged && !acq_load && !ahead_load_r;
  end

  // Take the result of the run presented ahead from the engine, which holds it, when it came while
  // the open run's candidates were weighed
  assign pairs_done = (pair_r == PAIR_W'(PAIRS)) || i_reacq;
  assign late_result = pairs_done && next_open_r && (next_done_r || run_done_seen);

  assign ahead_due = ahead_reached_r && reacq_slots && reacq_run_r && !pre_run_r && short_run &&
      !ahead_tried_r && !i_gen_busy;

  // Test a preamble run against the threshold of one symbol, and a run presented in REACQ against
  // that of its shorter span
  assign o_thresh = pre_run_r ? i_cfg.path_thresh : reacq_run_r ? reacq_thresh : span_thresh;

  // Drop a longer run that is still open when the channel enters REACQ or a fade check starts
  // The path may come back while that run still has most of its dwells to go, so a run over the
  // REACQ span starts at once. A result that comes in the same cycle is taken instead.
  assign restart = (i_reacq_entry || (check_set && !pre_run_r)) && !i_release &&
      (step_r == STEP_WAIT) && !reacq_run_r && !i_run_done;
  assign o_acq_abort = restart;

  // Start index of a preamble run, the sample of finger 0's first chip plus the planned offset
  snf_dwell_add u_pre_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_low  (pre_add_low_r),
      .i_high (pre_add_high_r),
      .i_a    (pre_first_r),
      .i_b    (INDEX_W'(pre_offset_r)),
      .o_sum  (pre_start_index)
  );

  // Register the plan terms of the preamble run
  // A preamble run is made only when the reference holds at most one code period and a chip,
  // because a shorter period repeats in the reference and its side lobes add up like a path.
  always_ff @(posedge i_clk) begin
    ref_samples_r <= (REF_W'(i_cfg.acq_segments) << ($clog2(ACQ_SEGMENT_CHIPS) + 1)) - REF_W'(2);
    pre_lead_r <= GAP_W'($signed(i_slack_left)) + pre_offset_r;
    pre_fits_r <= i_cfg.code_period >= ((CODE_PHASE_W'(i_cfg.acq_segments) << $clog2(
        ACQ_SEGMENT_CHIPS
    )) - CODE_PHASE_W'(1));
  end

  // Mark a valid peak whose offset lies from low to high
  function automatic logic peak_within(input logic valid, input logic [OFFSET_W-1:0] offset,
                                       input logic [OFFSET_W:0] low, input logic [OFFSET_W:0] high);
    return valid && ({1'b0, offset} >= low) && ({1'b0, offset} <= high);
  endfunction

  // Find the main path's cell in the peak list, the strongest entry within a chip of N/2
  assign main_offset = OFFSET_W'(i_cfg.acq_window >> 1);

  always_ff @(posedge i_clk) begin
    main_low_r  <= {1'b0, main_offset} - (OFFSET_W + 1)'(MAIN_CELL_SPAN);
    main_high_r <= {1'b0, main_offset} + (OFFSET_W + 1)'(MAIN_CELL_SPAN);
    for (int i = 0; i < NUM_PEAKS; i++) begin
      main_near_peak_r[i] <=
          peak_within(i_peak[i].valid, i_peak[i].location.offset, main_low_r, main_high_r);
    end
  end

  always_comb begin
    main_cell = '0;
    for (int i = NUM_PEAKS - 1; i >= 0; i--) begin
      if (main_near_peak_r[i]) main_cell = i_peak[i].energy;
    end
  end

  // Start a fade check when the main finger falls from LOCK_MAX
  // A fall after the last data chip is the end of the burst, not a fade, and is ignored.
  // Every run of the check is as short as a REACQ run, so a path that comes back within SIDE_LOBE
  // of the finger shows in the first run that holds it. The check ends when a run shows the
  // finger's own cell passing, or the finger at LOCK_MAX, with no cell of its side lobes more than
  // twice as strong, or when the main role moves to a finger on such a cell.
  assign main_held = i_finger_status[main_r].active && i_finger_status[main_r].locked &&
      (i_finger_status[main_r].lock_count >= i_cfg.lock_max);
  assign faint_fall = (held_finger_r == main_r) &&
      (i_finger_status[main_r].lock_count < count_last_r) && i_finger_status[main_r].lock_faint;
  assign main_faded = (i_reacq && !move_open_r) || (fall_run_r >= fade_fall_r) ||
      (faint_fall && (({1'b0, fall_run_r} + 9'd1) >= {1'b0, fade_fall_r}));
  assign check_set = i_reacq_entry || (main_held_r && !main_held && (held_finger_r == main_r) &&
      assigned_r[main_r] && !i_ending);
  assign short_run = i_reacq || check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_held_r   <= 1'b0;
      held_finger_r <= '0;
    end else begin
      main_held_r   <= main_held;
      held_finger_r <= main_r;
    end
  end

  // Count the main finger's faint misses since its last pass
  // A fade leaves the finger's statistic at the noise level, below the AGC target power, in nearly
  // every test. A finger that holds a path at a marginal statistic misses tests too, but seldom
  // that deep, so its other misses neither count nor end the run.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_last_r <= '0;
      fall_run_r   <= '0;
    end else begin
      count_last_r <= i_finger_status[main_r].lock_count;
      if ((held_finger_r != main_r) || main_held ||
          (i_finger_status[main_r].lock_count > count_last_r)) begin
        fall_run_r <= '0;
      end else if (faint_fall && (fall_run_r != '1)) begin
        fall_run_r <= fall_run_r + 1'b1;
      end
    end
  end

  // Note a fade check that has seen REACQ
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_reacq_r <= 1'b0;
    end else if (i_reacq) begin
      check_reacq_r <= 1'b1;
    end else if (!check_r && !check_set) begin
      check_reacq_r <= 1'b0;
    end
  end

  // Size the fall that starts the erasure, a quarter of LOCK_MAX and at least two faint misses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fade_fall_r <= 8'd2;
    end else begin
      fade_fall_r <= ((i_cfg.lock_max >> 2) > 8'd2) ? (i_cfg.lock_max >> 2) : 8'd2;
    end
  end

  // Mark the main finger's own cell and the cells of its side lobes
  always_ff @(posedge i_clk) begin
    own_low_r   <= {1'b0, main_offset} - (OFFSET_W + 1)'(1);
    own_high_r  <= {1'b0, main_offset} + (OFFSET_W + 1)'(1);
    lobe_low_r  <= {1'b0, main_offset} - (OFFSET_W + 1)'(LOBE_CELL_SPAN);
    lobe_high_r <= {1'b0, main_offset} + (OFFSET_W + 1)'(LOBE_CELL_SPAN);
    for (int i = 0; i < NUM_PEAKS; i++) begin
      own_peak_r[i] <= peak_within(
          i_peak[i].valid, i_peak[i].location.offset, own_low_r, own_high_r
      );
      lobe_peak_r[i] <= peak_within(
          i_peak[i].valid, i_peak[i].location.offset, lobe_low_r, lobe_high_r
      ) && !peak_within(
          i_peak[i].valid, i_peak[i].location.offset, own_low_r, own_high_r
      );
    end
  end

  // Take the first entry of the own cell, the strongest in the sorted list
  always_comb begin
    own_first = '0;
    own_cell  = '0;
    for (int i = NUM_PEAKS - 1; i >= 0; i--) begin
      if (own_peak_r[i]) begin
        own_first = NUM_PEAKS'(1) << i;
        own_cell  = i_peak[i].energy;
      end
    end
  end

  // Compare every side-lobe entry with twice the own cell
  always_ff @(posedge i_clk) begin
    own_first_r <= own_first;
    own_cell_r  <= own_cell;
    for (int i = 0; i < NUM_PEAKS; i++) begin
      lobe_over_r[i] <= lobe_peak_r[i] && ({1'b0, i_peak[i].energy} > {own_cell_r, 1'b0});
    end
  end

  // Date the run against the opening of the fade check
  // The own cell of a run's first dwell correlates the 2M samples that end N/2 after its start
  // index, so a run placed just after the opening can still hold the path where it was before the
  // fade. Its own cell then passes while the main finger sits on a side lobe of a path that came
  // back moved, so that pass closes the check only once the main finger reaches LOCK_MAX before the
  // next result. The low bits of the indices cover the lead of every run.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_index_r  <= '0;
      open_settle_r <= '0;
      run_start_r   <= '0;
      run_fresh_r   <= 1'b0;
    end else begin
      if (check_set && !check_r) open_index_r <= i_index[RUN_AGE_W-1:0];
      open_settle_r <= {open_settle_r[0], check_set && !check_r};
      if (acq_load) run_start_r <= acq_cmd.start_index[RUN_AGE_W-1:0];
      run_fresh_r <= run_lead_r >= $signed(run_reach_r);
    end
    run_reach_r <= (RUN_AGE_W'(i_cfg.acq_segments) << SEGMENT_SAMPLE_SHIFT) -
        RUN_AGE_W'(i_cfg.acq_window >> 1);
    run_lead_r <= $signed(run_start_r - open_index_r);
  end

  assign run_fresh = run_fresh_r && (open_settle_r == '0);

  assign own_pass = |(own_first_r & i_detect_pass);
  assign strong_cand = check_r && ({1'b0, i_peak[chosen_r].energy} > {own_kept_r, 1'b0});
  assign stale_cand = check_r && reacq_run_r && !pre_run_r && !fresh_kept_r &&
      (i_peak[chosen_r].energy > own_kept_r);
  assign weighing = (step_r >= STEP_NEXT) && (step_r <= STEP_ASSIGN_FINGER);
  assign check_verdict = check_r && reacq_run_r && !pre_run_r && !(|lobe_over_r);
  assign check_clear = check_verdict && own_pass && run_fresh && !move_open_r;
  assign stale_pass = check_verdict && own_pass && !run_fresh;

  // Mark the fingers that hold their path
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      finger_held_r[f] <= i_finger_status[f].active && i_finger_status[f].locked &&
          (i_finger_status[f].lock_count >= i_cfg.lock_max);
    end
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
      .i_assign_valid (i_finger_cmd.assign_valid),
      .i_assign_finger(i_finger_cmd.finger),
      .i_assign_index (i_finger_cmd.start_index),
      .i_assign_phase (i_handoff_phase),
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

  // Compare a candidate with a finger, or a finger with another
  always_comb begin
    if (step_r == STEP_PAIR_NEXT || step_r == STEP_PAIR_WAIT) begin
      compare_cand_index = snap_index[pair_high];
      compare_cand_fine  = snap_fine[pair_high];
      compare_cand_phase = snap_phase[pair_high];
      compare_ref        = pair_low;
    end else begin
      compare_cand_index = i_handoff_start_index;
      compare_cand_fine  = '0;
      compare_cand_phase = i_handoff_phase;
      compare_ref        = compare_finger_r;
    end
    compare_window = i_reacq ? i_cfg.reacq_window : i_cfg.path_window;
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

  // Refuse a candidate on a finger's path, or on the side lobe of a stronger one
  assign compare_side = !compare_far && (compare_delay < SIDE_LOBE) && (compare_delay > -SIDE_LOBE);

  // Mark the entries of the run at least as strong as the candidate
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PEAKS; i++) begin
      stronger_r[i] <= i_peak[i].valid && (PEAK_W'(i) != chosen_r) &&
          (i_peak[i].energy >= i_peak[chosen_r].energy);
    end
  end

  // Mark the entries of the run at least half as strong as the candidate
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PEAKS; i++) begin
      half_r[i] <= i_peak[i].valid && (PEAK_W'(i) != chosen_r) &&
          ({i_peak[i].energy, 1'b0} >= {1'b0, i_peak[chosen_r].energy});
    end
  end

  // Find such entries within half a chip of the finger's own offset
  always_comb begin
    side_held = 1'b0;
    side_half = 1'b0;
    for (int i = 0; i < NUM_PEAKS; i++) begin
      side_distance[i] = $signed({2'b00, i_peak[i].location.offset}) - side_cell_r;
      if ((side_distance[i] <= FINGER_CELL_SPAN) && (side_distance[i] >= -FINGER_CELL_SPAN)) begin
        if (stronger_r[i]) side_held = 1'b1;
        if (half_r[i]) side_half = 1'b1;
      end
    end
  end

  // Note an own-cell candidate whose delay puts it off the main finger
  assign far_now = check_r && own_chosen_r && !compare_on && (compare_finger_r == main_r);

  // Refuse a candidate on the main finger's own path in REACQ
  assign compare_on = !compare_far && (compare_delay < HALF_CHIP) && (compare_delay > -HALF_CHIP);

  snf_dwell_slew u_slew (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (slew_start_r),
      .i_target_index(i_handoff_start_index),
      .i_target_phase(i_handoff_phase),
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

  assign main_r = i_main;

  // A symbol phase command moved the copy before the jump, which would hide it
  assign copy_kept = i_code[GEN_ACQ].chip_in_sym == copy_chip_r;

  // Watch the main finger's chips for a symbol phase command while the acquisition generator
  // jumps, because the jump holds that generator and the command does not reach it
  assign watch_step = watch_valid_r && (watch_finger_r == main_r) &&
      (i_finger_status[main_r].code_phase ==
       ((watch_phase_r == i_cfg.code_period - 1'b1) ? '0 : watch_phase_r + 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_valid_r <= 1'b0;
      watch_moved_r <= 1'b0;
    end else begin
      if (i_finger_status[main_r].chip_valid) begin
        watch_finger_r <= main_r;
        watch_valid_r  <= 1'b1;
        watch_phase_r  <= i_finger_status[main_r].code_phase;
        watch_chip_r   <= i_finger_status[main_r].chip_in_sym;
        if (watch_step && i_finger_status[main_r].chip_in_sym !=
            ((watch_chip_r == i_cfg.sf - 1'b1) ? '0 : watch_chip_r + 1'b1)) begin
          watch_moved_r <= 1'b1;
        end
      end
      if (step_r == STEP_JUMP) watch_moved_r <= 1'b0;
    end
  end

  // Note a symbol phase command of the last cycle
  // The code unit shows a command in chip_in_sym two cycles after it is given, so a command of
  // the cycle before the run is presented would move GEN_ACQ off the boundary after the check.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sym_phase_r <= 1'b0;
    else sym_phase_r <= i_sym_phase;
  end

  // Keep every done pulse that lands while the search is held
  // Channel control holds the search in the cycle it enters REACQ, and a sub-unit or the channel
  // can finish in that cycle. The pulse is then shown in the next enabled cycle, in the same step,
  // as if it had come one cycle later. Every result that goes with it is held by its source.
  assign held = !i_enable && !i_release;
  assign pulse = {
    i_gen_accept, i_run_done, i_detect_done, i_handoff_done, aim_done, compare_done, slew_done
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_held_r <= '0;
    end else begin
      pulse_held_r <= (held && !restart) ? (pulse_held_r | pulse) : '0;
    end
  end

  assign {accept_seen, run_done_seen, detect_done_seen, handoff_done_seen, aim_done_seen,
          compare_done_seen, slew_done_seen} = pulse | pulse_held_r;

  // Take a compare result in either step that waits for one
  assign compare_taken = i_enable && !i_release && compare_done_seen &&
      (step_r == STEP_COMPARE_WAIT || step_r == STEP_PAIR_WAIT);

  // Hand the main role to the strongest finger when the main one is released
  assign main_set = i_enable && !i_release && (step_r == STEP_PAIR_WAIT) && compare_done_seen &&
      compare_near && (weaker == main_r);

  // Move the main role to a stronger path at its finger's first chip
  // The move is made only while the unique word is searched, because the symbol unit and burst
  // framing then restart the search on the new main finger. After the unique word the frame and
  // the time stamp follow the main finger, so it stays.
  assign promote_take = promote_r && i_enable && !i_release && !main_set && !i_reacq &&
      i_uw_search && assigned_r[promote_finger_r] && i_finger_status[promote_finger_r].chip_valid;

  // Move the main role off the flank of a stronger path at the new finger's first chip
  // The old main finger is released in the same cycle, so its symbols no longer count. The new
  // finger was planned on the main finger's symbol frame moved by the path delay, so the frame
  // goes on. The steps that give a finger command of their own are left out, which also keeps
  // the move apart from a main hand-over in STEP_PAIR_WAIT, and a pending promotion goes first.
  // Both are told apart by registers only, to keep the compare result off this term.
  assign flank_take = flank_r && !promote_r && i_enable && !i_release &&
      assigned_r[flank_finger_r] && (flank_finger_r != main_r) &&
      i_finger_status[flank_finger_r].chip_valid && (step_r != STEP_DECIDE) &&
      (step_r != STEP_ASSIGN_FINGER) && (step_r != STEP_PAIR_WAIT);

  // Erase the main finger's next symbols when the check stops erasing
  // Symbols received before the end can still be combined after it, for example at once when a
  // move releases the old main finger, so the erasure runs on from the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
    end else begin
      if (i_release || i_handoff_assign) begin
        tail_r <= '0;
      end else if (faded_r) begin
        tail_r <= TAIL_W'(ERASE_TAIL);
      end else if (tail_r != '0 && i_finger_status[main_r].chip_valid &&
                   i_finger_status[main_r].sym_start) begin
        tail_r <= tail_r - 1'b1;
      end
    end
  end

  // Follow the finger that a fade check moved the main role to, while it stays locked
  // Its path passed the run's threshold above the own cell, so once the finger has passed a lock
  // test it returns the channel from REACQ before its lock count reaches LOCK_MAX.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_r        <= 1'b0;
      moved_finger_r <= '0;
    end else if (flank_take) begin
      moved_r        <= 1'b1;
      moved_finger_r <= flank_finger_r;
    end else if (i_release || i_handoff_assign || main_set || promote_take ||
                 !assigned_r[moved_finger_r] || !i_finger_status[moved_finger_r].locked) begin
      moved_r <= 1'b0;
    end
  end

  // Keep the finger planned for a move apart from the main finger until it takes the main role
  // The pair test would weigh it before its first chip, and the main finger may have pulled in
  // towards the path in the meantime without holding it.
  assign flank_pair = flank_r && ((pair_low == main_r && pair_high == flank_finger_r) ||
                                  (pair_high == main_r && pair_low == flank_finger_r));

  // Present a run only while the copy is still on the boundary and no symbol phase command is on
  // its way, because such a command moves every generator, GEN_ACQ included
  assign present_ok = aim_in_time && (i_code[GEN_ACQ].chip_in_sym == '0) &&
      !(aim_jump && watch_moved_r) && !sym_phase_r && !i_sym_phase;

  always_comb begin
    path_cmd             = '0;
    path_cmd.mode        = ACQ_RUN_PATH;
    path_cmd.dwells      = short_run ? reacq_dwells : span_dwells;
    path_cmd.timed       = 1'b1;
    path_cmd.start_index = aim_start_index;
  end

  // Fill the channel's command slots
  // The slot is free in every step that loads it, because the step before waits for it.
  always_comb begin
    gen_load = 1'b0;
    gen_cmd  = '0;
    acq_load = 1'b0;
    acq_cmd  = '0;
    if (i_enable && !i_release) begin
      case (step_r)
        STEP_PRE_COPY: begin
          // Copy finger 0's generator, which waits on its first chip
          gen_load       = !i_gen_busy;
          gen_cmd.op     = GEN_COPY;
          gen_cmd.gen    = GEN_W'(GEN_ACQ);
          gen_cmd.source = GEN_W'(main_r);
        end
        STEP_PRE_SLEW: begin
          gen_load     = !i_gen_busy;
          gen_cmd.op   = GEN_SLEW;
          gen_cmd.gen  = GEN_W'(GEN_ACQ);
          gen_cmd.slew = (CODE_PHASE_W + 1)'(pre_move_r);
        end
        STEP_PRE_HOLD: begin
          acq_load            = pre_lead_r >= GAP_W'(PREAMBLE_HOLD);
          acq_cmd.mode        = ACQ_RUN_PATH;
          acq_cmd.dwells      = ACQ_DWELLS_W'(1);
          acq_cmd.timed       = 1'b1;
          acq_cmd.whole       = 1'b1;
          acq_cmd.start_index = pre_start_index;
        end
        STEP_COPY: begin
          // Start the reference at the main finger's code phase
          gen_load       = !i_gen_busy;
          gen_cmd.op     = GEN_COPY;
          gen_cmd.gen    = GEN_W'(GEN_ACQ);
          gen_cmd.source = GEN_W'(main_r);
        end
        STEP_SLEW: begin
          // Move the copy onto the next symbol boundary and the lead past it
          gen_load     = !i_gen_busy;
          gen_cmd.op   = GEN_SLEW;
          gen_cmd.gen  = GEN_W'(GEN_ACQ);
          gen_cmd.slew = (CODE_PHASE_W + 1)'(aim_slew);
        end
        STEP_JUMP: begin
          // Move the reference back to an earlier symbol boundary of the main path
          gen_load      = !i_gen_busy && copy_kept;
          gen_cmd.op    = GEN_JUMP;
          gen_cmd.gen   = GEN_W'(GEN_ACQ);
          gen_cmd.phase = aim_jump_phase;
        end
        STEP_HOLD: begin
          acq_load = !ahead_r && present_ok;
          acq_cmd  = path_cmd;
        end
        STEP_DETECT: begin
          // Present the run placed ahead once the open run's result has been tested, so that
          // the fade check dates that result by its own run
          acq_load = ahead_ready_r && detect_done_seen && short_run && present_ok;
          acq_cmd  = path_cmd;
        end
        STEP_ASSIGN_COPY: begin
          gen_load       = !i_gen_busy;
          gen_cmd.op     = GEN_COPY;
          gen_cmd.gen    = GEN_W'(target_r);
          gen_cmd.source = GEN_W'(main_r);
        end
        STEP_ASSIGN_SLEW_CALC: begin
          gen_load     = slew_done_seen && slew_ok;
          gen_cmd.op   = GEN_SLEW;
          gen_cmd.gen  = GEN_W'(target_r);
          gen_cmd.slew = slew;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r           <= STEP_IDLE;
      assigned_r       <= '0;
      chosen_r         <= '0;
      finger_cmd_r     <= '0;
      discard_r        <= 1'b0;
      detect_start_r   <= 1'b0;
      handoff_start_r  <= 1'b0;
      compare_start_r  <= 1'b0;
      slew_start_r     <= 1'b0;
      path_pass_r      <= '0;
      path_next_r      <= '0;
      compare_finger_r <= '0;
      compare_done_r   <= 1'b0;
      near_r           <= 1'b0;
      side_r           <= 1'b0;
      main_near_r      <= 1'b0;
      strong_r         <= 1'b0;
      within_r         <= 1'b0;
      main_delay_r     <= '0;
      target_r         <= '0;
      pair_r           <= '0;
      aim_start_r      <= 1'b0;
      settle_r         <= '0;
      pre_due_r        <= 1'b0;
      pre_run_r        <= 1'b0;
      reacq_run_r      <= 1'b0;
      pre_add_low_r    <= 1'b0;
      pre_add_high_r   <= 1'b0;
      promote_r        <= 1'b0;
      promote_finger_r <= '0;
      check_r          <= 1'b0;
      faded_r          <= 1'b0;
      flank_r          <= 1'b0;
      flank_finger_r   <= '0;
      flank_moved_r    <= 1'b0;
      move_open_r      <= 1'b0;
      move_took_r      <= 1'b0;
      strong_any_r     <= 1'b0;
      holder_r         <= 1'b0;
      holder_finger_r  <= '0;
      pulled_r         <= 1'b0;
      held_close_r     <= 1'b0;
      close_kept_r     <= 1'b0;
      flank_cand_r     <= 1'b0;
      own_chosen_r     <= 1'b0;
      own_far_r        <= 1'b0;
      far_cand_r       <= 1'b0;
      far_near_r       <= 1'b0;
      ahead_r          <= 1'b0;
      ahead_tried_r    <= 1'b0;
      ahead_done_r     <= 1'b0;
      ahead_ready_r    <= 1'b0;
      next_open_r      <= 1'b0;
      next_done_r      <= 1'b0;
    end else begin
      finger_cmd_r    <= '0;
      discard_r       <= 1'b0;
      detect_start_r  <= 1'b0;
      handoff_start_r <= 1'b0;
      compare_start_r <= 1'b0;
      slew_start_r    <= 1'b0;
      aim_start_r     <= 1'b0;
      pre_add_low_r   <= 1'b0;
      pre_add_high_r  <= pre_add_low_r;

      // Give up a pending move once it is taken or can no longer be made
      if (promote_take || !i_uw_search || !assigned_r[promote_finger_r] || i_reacq) begin
        promote_r <= 1'b0;
      end
      if (promote_take) discard_r <= 1'b1;

      // Follow the fade check, and erase once the fall is deep enough
      // The check concerns one main finger, so a change of the main finger closes it, except the
      // move of the check itself. The faint misses counted up to the move are the old finger's.
      if (check_set) check_r <= 1'b1;
      if (check_r && main_faded && (held_finger_r == main_r)) faded_r <= 1'b1;

      // Stop erasing once the main finger holds its path again, unless the check has seen REACQ
      // A finger returns from REACQ only at LOCK_MAX, so that check erases until a run closes it.
      if (faded_r && main_held && !check_reacq_r && !i_reacq) faded_r <= 1'b0;
      if ((held_finger_r != main_r) && !(move_took_r && (main_r == flank_finger_r))) begin
        check_r <= 1'b0;
        faded_r <= 1'b0;
      end

      // Close the fade check once the main finger holds the path that a run found near it or on it
      // The close waits while the run's candidates are weighed and while a move is planned, because
      // a finger on the flank of a returned path can reach LOCK_MAX in the meantime.
      if (!check_r) pulled_r <= 1'b0;
      if (pulled_r && check_r && main_held && (held_finger_r == main_r) && !weighing && !flank_r) begin
        check_r  <= 1'b0;
        faded_r  <= 1'b0;
        pulled_r <= 1'b0;
      end

      // Keep the check open after a move until the new main finger holds its path
      // The run that gave the finger can have taken a noise cell for the path when the own cell
      // was empty, and the next run must then be able to move the main role again. REACQ does not
      // restart the erasure meanwhile, because the symbol unit erases in REACQ by itself and the
      // moved finger leaves REACQ at its first pass, well before LOCK_MAX.
      if (!check_r || check_set) move_open_r <= 1'b0;
      if (move_open_r && check_r && main_held && (held_finger_r == main_r) && !weighing &&
          !flank_r) begin
        check_r     <= 1'b0;
        faded_r     <= 1'b0;
        move_open_r <= 1'b0;
      end

      // Move the main role and stop erasing
      if (!assigned_r[flank_finger_r]) flank_r <= 1'b0;
      move_took_r <= flank_take;
      if (flank_take) begin
        finger_cmd_r.release_valid <= 1'b1;
        finger_cmd_r.finger        <= main_r;
        assigned_r[main_r]         <= 1'b0;
        discard_r                  <= 1'b1;
        flank_r                    <= 1'b0;
        faded_r                    <= 1'b0;
        flank_moved_r              <= 1'b1;
        if (check_r) move_open_r <= 1'b1;
      end

      // Keep finger 0's first chip for the preamble run
      if (i_handoff_assign) begin
        promote_r     <= 1'b0;
        check_r       <= 1'b0;
        faded_r       <= 1'b0;
        move_open_r   <= 1'b0;
        flank_r       <= 1'b0;
        flank_moved_r <= 1'b0;
        assigned_r    <= NUM_FINGERS'(1);
        pre_due_r     <= 1'b1;
        pre_first_r   <= i_handoff_start_index;
        pre_phase_r   <= i_handoff_phase;
      end

      if (i_release) begin
        // Drop the search and forget every finger
        step_r        <= STEP_IDLE;
        assigned_r    <= '0;
        pre_due_r     <= 1'b0;
        pre_run_r     <= 1'b0;
        reacq_run_r   <= 1'b0;
        promote_r     <= 1'b0;
        check_r       <= 1'b0;
        faded_r       <= 1'b0;
        move_open_r   <= 1'b0;
        flank_r       <= 1'b0;
        flank_moved_r <= 1'b0;
        held_close_r  <= 1'b0;
        ahead_r       <= 1'b0;
        ahead_done_r  <= 1'b0;
        ahead_ready_r <= 1'b0;
        next_open_r   <= 1'b0;
        next_done_r   <= 1'b0;
      end else if (restart) begin
        step_r        <= STEP_IDLE;
        held_close_r  <= 1'b0;
        ahead_r       <= 1'b0;
        ahead_done_r  <= 1'b0;
        ahead_ready_r <= 1'b0;
        next_open_r   <= 1'b0;
        next_done_r   <= 1'b0;
      end else if (i_enable) begin
        // Note a result that comes while the next run is placed or the run before is weighed
        if (ahead_r && run_done_seen) ahead_done_r <= 1'b1;
        if (next_open_r && run_done_seen) next_done_r <= 1'b1;
        if (acq_load) ahead_tried_r <= 1'b0;

        case (step_r)
          STEP_IDLE: begin
            pre_run_r <= 1'b0;
            if (i_start) begin
              pre_due_r <= 1'b0;
              step_r    <= (pre_due_r && pre_fits_r) ? STEP_PRE_COPY : STEP_COPY;
            end
          end

          STEP_PRE_COPY: begin
            if (gen_load) step_r <= STEP_PRE_READ;
          end

          STEP_PRE_READ: begin
            // Plan the reference N/4 chips past finger 0's first chip, which puts that chip on
            // offset N/2 and the first sample of every offset at or after it
            if (!i_gen_busy) begin
              pre_gap_r <= GAP_W'($signed(i_slack_left));
              pre_short_r <= GAP_W'(PREAMBLE_LEAD) + GAP_W'(i_cfg.acq_window >> 3);
              step_r <= STEP_PRE_SHORT;
            end
          end

          STEP_PRE_SHORT: begin
            pre_short_r <= pre_short_r - GAP_W'(ref_samples_r);
            step_r      <= STEP_PRE_DEFICIT;
          end

          STEP_PRE_DEFICIT: begin
            pre_deficit_r <= pre_short_r - pre_gap_r;
            step_r        <= STEP_PRE_PLAN;
          end

          STEP_PRE_PLAN: begin
            // Move the reference on by the samples missing from the lead. Fall back to the
            // symbol-anchored search when that is over 1,023 chips or finger 0 has moved.
            if (pre_deficit_r > GAP_W'(PREAMBLE_MOVE_MAX) ||
                i_code[GEN_ACQ].epoch != pre_phase_r) begin
              step_r <= STEP_COPY;
            end else begin
              if (pre_deficit_r > 0) begin
                pre_move_r   <= CODE_PHASE_W'(i_cfg.acq_window >> 2) + CODE_PHASE_W'(pre_deficit_r);
                pre_offset_r <= GAP_W'(ref_samples_r) + (pre_deficit_r <<< 1);
              end else begin
                pre_move_r   <= CODE_PHASE_W'(i_cfg.acq_window >> 2);
                pre_offset_r <= GAP_W'(ref_samples_r);
              end
              pre_add_low_r <= 1'b1;
              step_r        <= STEP_PRE_SLEW;
            end
          end

          STEP_PRE_SLEW: begin
            if (gen_load) step_r <= STEP_PRE_ACCEPT;
          end

          STEP_PRE_ACCEPT: begin
            // Wait out the slew at two chips per cycle
            if (accept_seen) begin
              settle_r <= CODE_PHASE_W'((pre_move_r + 1'b1) >> 1) + CODE_PHASE_W'(COMPARE_CYCLES);
              step_r   <= STEP_PRE_SETTLE;
            end
          end

          STEP_PRE_SETTLE: begin
            if (settle_r == '0) begin
              step_r <= STEP_PRE_HOLD;
            end else begin
              settle_r <= settle_r - 1'b1;
            end
          end

          STEP_PRE_HOLD: begin
            pre_run_r   <= acq_load;
            reacq_run_r <= 1'b0;
            step_r      <= acq_load ? STEP_WAIT : STEP_COPY;
          end

          STEP_COPY: begin
            if (gen_load) step_r <= STEP_READ;
          end

          STEP_READ: begin
            // Read the copy, which stays put until it is slewed or the run requests chips
            if (!i_gen_busy) begin
              copy_phase_r <= i_code[GEN_ACQ].epoch;
              copy_chip_r  <= i_code[GEN_ACQ].chip_in_sym;
              main_index_r <= snap_index[main_r];
              main_phase_r <= snap_phase[main_r];
              aim_start_r  <= 1'b1;
              step_r       <= STEP_AIM;
            end
          end

          STEP_AIM: begin
            if (aim_done_seen) begin
              settle_r <= CODE_PHASE_W'(COMPARE_CYCLES);
              if (!aim_ok && ahead_r) begin
                ahead_r <= 1'b0;
                step_r  <= STEP_WAIT;
              end else if (!aim_ok) begin
                pair_r <= '0;
                step_r <= STEP_PAIR_NEXT;
              end else if (aim_jump) begin
                step_r <= STEP_JUMP;
              end else if (aim_slew == '0) begin
                step_r <= STEP_SLEWING;
              end else begin
                step_r <= STEP_SLEW;
              end
            end
          end

          STEP_SLEW: begin
            if (gen_load) step_r <= STEP_SLEW_WAIT;
          end

          STEP_JUMP: begin
            if (gen_load) begin
              step_r <= STEP_SLEW_WAIT;
            end else if (!i_gen_busy) begin
              step_r <= STEP_COPY;
            end
          end

          STEP_SLEW_WAIT: begin
            // Wait out the slew at two chips per cycle or the jump, since a chip request would
            // overtake either
            if (accept_seen) begin
              if (aim_jump) begin
                settle_r <= CODE_PHASE_W'(JUMP_CYCLES + COMPARE_CYCLES);
              end else begin
                settle_r <= CODE_PHASE_W'((aim_slew + 1'b1) >> 1) + CODE_PHASE_W'(COMPARE_CYCLES);
              end
              step_r <= STEP_SLEWING;
            end
          end

          STEP_SLEWING: begin
            if (settle_r == '0) begin
              step_r <= STEP_HOLD;
            end else begin
              settle_r <= settle_r - 1'b1;
            end
          end

          STEP_HOLD: begin
            // Plan the run again when the start is no longer far enough ahead or the boundary moved
            // A run placed ahead waits for the open run's result and is presented after its test.
            if (ahead_r) begin
              if (run_done_seen || ahead_done_r) begin
                ahead_r        <= 1'b0;
                ahead_done_r   <= 1'b0;
                ahead_ready_r  <= 1'b1;
                detect_start_r <= 1'b1;
                step_r         <= STEP_DETECT;
              end
            end else begin
              reacq_run_r <= short_run;
              step_r      <= acq_load ? STEP_WAIT : STEP_COPY;
            end
          end

          STEP_WAIT: begin
            // Place the next REACQ run once the open one no longer needs GEN_ACQ
            if (run_done_seen || ahead_done_r) begin
              ahead_done_r   <= 1'b0;
              detect_start_r <= 1'b1;
              step_r         <= STEP_DETECT;
            end else if (ahead_due) begin
              ahead_r       <= 1'b1;
              ahead_tried_r <= 1'b1;
              step_r        <= STEP_COPY;
            end
          end

          STEP_DETECT: begin
            if (detect_done_seen) begin
              ahead_ready_r    <= 1'b0;
              next_open_r      <= acq_load;
              path_pass_r      <= i_detect_pass;
              path_next_r      <= '0;
              main_cell_r      <= main_cell;
              own_kept_r       <= own_cell_r;
              own_first_kept_r <= own_first_r;
              fresh_kept_r     <= run_fresh;
              pulled_r         <= stale_pass;
              held_close_r     <= check_verdict && main_held && !check_clear;
              close_kept_r     <= 1'b0;
              step_r           <= STEP_NEXT;
              if (check_clear) begin
                check_r <= 1'b0;
                faded_r <= 1'b0;
              end
            end
          end

          STEP_NEXT: begin
            if (path_found) begin
              chosen_r        <= path_found_index;
              handoff_start_r <= 1'b1;
              step_r          <= STEP_CALC;
            end else begin
              pair_r <= '0;
              step_r <= STEP_PAIR_NEXT;
            end
          end

          STEP_CALC: begin
            if (handoff_done_seen) begin
              compare_finger_r <= '0;
              compare_done_r   <= 1'b0;
              side_r           <= 1'b0;
              near_r           <= 1'b0;
              main_near_r      <= 1'b0;
              within_r         <= 1'b0;
              strong_r         <= strong_cand && !i_reacq;
              strong_any_r     <= strong_cand;
              holder_r         <= 1'b0;
              flank_cand_r     <= 1'b0;
              own_chosen_r     <= own_first_kept_r[chosen_r];
              own_far_r        <= 1'b0;
              far_cand_r       <= 1'b0;
              if (i_handoff_ok) begin
                step_r <= STEP_COMPARE;
              end else begin
                path_next_r <= chosen_r + 1'b1;
                if (chosen_r == PEAK_W'(NUM_PEAKS - 1)) path_pass_r <= '0;
                step_r <= STEP_NEXT;
              end
            end
          end

          STEP_COMPARE: begin
            // Weigh the side lobe of the last finger compared
            side_r <= 1'b0;
            if (side_r && side_held) near_r <= 1'b1;

            // Weigh an own-cell candidate away from the main finger against the finger's cell
            // The run's cells lie on the main finger's frame at the run's start, so a finger that
            // has moved since can leave another path in its own-cell offsets. The delay shows it.
            far_cand_r <= 1'b0;
            if (far_cand_r && !(side_r && side_half)) begin
              own_far_r    <= 1'b1;
              close_kept_r <= 1'b1;
              flank_cand_r <= 1'b1;
            end
            if (far_cand_r && side_r && side_half && far_near_r) near_r <= 1'b1;
            if (compare_found) begin
              compare_finger_r <= compare_found_index;
              compare_start_r  <= 1'b1;
              step_r           <= STEP_COMPARE_WAIT;
            end else begin
              step_r <= STEP_DECIDE;
            end
          end

          STEP_COMPARE_WAIT: begin
            if (compare_done_seen) begin
              if (compare_finger_r == main_r) begin
                within_r     <= compare_within;
                main_delay_r <= compare_delay;
                main_near_r  <= compare_on;
                far_cand_r   <= far_now;
                far_near_r   <= compare_near && !i_reacq;
              end
              // Keep the check open for a strong path on the main finger's flank
              // A finger that held no path when the run was placed can have moved since, so the
              // run's side-lobe cells miss such a path and only its delay shows it.
              if ((compare_finger_r == main_r) && strong_any_r && compare_side && !compare_on) begin
                close_kept_r <= 1'b1;
                flank_cand_r <= 1'b1;
              end
              // Let a fade check move the main role to a strong path within a chip of its finger
              // Both terms take the strong path whatever the state, because the channel can return
              // from REACQ to TRACK between the candidate's arithmetic and its decision.
              if (compare_near &&
                  !((strong_any_r || (far_now && !i_reacq)) && (compare_finger_r == main_r)))
                near_r <= 1'b1;
              // Note another finger that holds the strong path of a fade check
              if (compare_near && strong_any_r && (compare_finger_r != main_r) &&
                  finger_held_r[compare_finger_r]) begin
                holder_r        <= 1'b1;
                holder_finger_r <= compare_finger_r;
              end
              // The finger's offset in the run is the candidate's less the delay, in samples
              if (compare_side) begin
                side_r <= 1'b1;
                side_cell_r <= $signed(
                    {2'b00, i_peak[chosen_r].location.offset}
                ) - CELL_W'((compare_delay + $signed(
                    DELAY_W'(32)
                )) >>> 6);
              end
              if (compare_finger_r == FINGER_W'(NUM_FINGERS - 1)) begin
                compare_done_r <= 1'b1;
              end else begin
                compare_finger_r <= compare_finger_r + 1'b1;
              end
              step_r <= STEP_COMPARE;
            end
          end

          STEP_DECIDE: begin
            // Close the fade check when its strong path lies within half a chip of the main finger
            // The run's cells are placed on the main finger's frame at the run's start, so a
            // finger that pulls in the returned path during the run finds it off its own cell.
            if (strong_r && check_r && reacq_run_r && !pre_run_r && main_near_r && !move_open_r) begin
              check_r <= 1'b0;
              faded_r <= 1'b0;
            end

            // In REACQ wait for the main finger to hold that path before the check closes
            // The first REACQ run after a lock loss can show the path where it was before the fade,
            // and a finger on noise never reaches LOCK_MAX. A check that has seen REACQ waits the
            // same way, because the channel can return to TRACK while the candidate is weighed.
            if (strong_any_r && (i_reacq || check_reacq_r) && check_r && reacq_run_r && !pre_run_r &&
                main_near_r) begin
              pulled_r <= 1'b1;
            end

            // Move the main role to a finger that already holds the strong path of a fade check
            // Such a candidate is refused as that finger's own path, so no finger is assigned for
            // the move, and the main finger would otherwise stay on the flank or on noise.
            if (holder_r && check_r && !main_near_r && !flank_r && !held_close_r) begin
              flank_r        <= 1'b1;
              flank_finger_r <= holder_finger_r;
            end

            // In REACQ a finger may be taken back for the candidate. Only a candidate within half a
            // chip of the main finger is refused, because every finger has lost lock and may have
            // drifted. A fade check refuses its strong path on the same terms for the main finger.
            if (within_r && !(i_reacq ? main_near_r : (near_r || (strong_any_r && main_near_r))) &&
                (free_found || i_reacq) && (free_found || evict_found)) begin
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
              step_r <= STEP_NEXT;
            end
          end

          STEP_ASSIGN_COPY: begin
            if (gen_load) step_r <= STEP_ASSIGN_READ;
          end

          STEP_ASSIGN_READ: begin
            // The copy shows in the generator's state the cycle after it is accepted
            if (!i_gen_busy) begin
              copy_phase_r <= i_code[target_r].epoch;
              main_index_r <= snap_index[main_r];
              main_fine_r  <= snap_fine[main_r];
              main_phase_r <= snap_phase[main_r];
              slew_start_r <= 1'b1;
              step_r       <= STEP_ASSIGN_SLEW_CALC;
            end
          end

          STEP_ASSIGN_SLEW_CALC: begin
            if (slew_done_seen) begin
              if (slew_ok) begin
                step_r <= STEP_ASSIGN_SLEW;
              end else begin
                pair_r <= '0;
                step_r <= STEP_PAIR_NEXT;
              end
            end
          end

          STEP_ASSIGN_SLEW: begin
            if (accept_seen) begin
              pair_r <= '0;
              step_r <= slew_slack_ok ? STEP_ASSIGN_FINGER : STEP_PAIR_NEXT;
            end
          end

          STEP_ASSIGN_FINGER: begin
            finger_cmd_r.assign_valid <= 1'b1;
            finger_cmd_r.finger       <= target_r;
            finger_cmd_r.start_index  <= i_handoff_start_index;
            finger_cmd_r.nco_phase    <= '0;
            finger_cmd_r.nco_freq     <= i_finger_status[main_r].nco_freq;
            assigned_r[target_r]      <= 1'b1;
            step_r                    <= STEP_PAIR_NEXT;
            // Plan the move when the new path beats the main path's cell in the same run
            if (pre_run_r && !i_reacq && i_peak[chosen_r].energy > main_cell_r) begin
              promote_r        <= 1'b1;
              promote_finger_r <= target_r;
            end
            // Plan the move off the main finger in a fade check for a path more than twice as strong
            // as the finger's own cell. The finger may sit on the flank of that path or have drifted
            // further in the fade. A run placed too soon after the opening can hold the faded path
            // in its own cell, so there any path stronger than that cell will do.
            if ((strong_cand || stale_cand || own_far_r) && (!held_close_r || flank_cand_r)) begin
              flank_r        <= 1'b1;
              flank_finger_r <= target_r;
            end
          end

          STEP_PAIR_NEXT: begin
            // Close the check on a held main finger once no strong candidate lies on its flank
            if (held_close_r && !close_kept_r && main_held && (held_finger_r == main_r)) begin
              check_r <= 1'b0;
              faded_r <= 1'b0;
            end
            held_close_r <= 1'b0;

            // Lock counts mean nothing while every finger has lost lock, so REACQ keeps all
            // Go on with the run presented ahead, whose result may already be in.
            if (pairs_done) begin
              next_open_r <= 1'b0;
              next_done_r <= 1'b0;
              if (late_result) begin
                detect_start_r <= 1'b1;
                step_r         <= STEP_DETECT;
              end else begin
                step_r <= next_open_r ? STEP_WAIT : STEP_IDLE;
              end
            end else if (assigned_r[pair_low] && assigned_r[pair_high] && !flank_pair) begin
              compare_start_r <= 1'b1;
              step_r          <= STEP_PAIR_WAIT;
            end else begin
              pair_r <= pair_r + 1'b1;
            end
          end

          STEP_PAIR_WAIT: begin
            if (compare_done_seen) begin
              // Release the weaker of two fingers on one path
              if (compare_near) begin
                finger_cmd_r.release_valid <= 1'b1;
                finger_cmd_r.finger        <= weaker;
                assigned_r[weaker]         <= 1'b0;
                if (weaker == main_r) discard_r <= 1'b1;
              end
              pair_r <= pair_r + 1'b1;
              step_r <= STEP_PAIR_NEXT;
            end
          end

          default: step_r <= STEP_IDLE;
        endcase
      end
    end
  end

  assign o_busy          = step_r != STEP_IDLE;
  assign o_result_hold   = next_open_r;
  assign o_result_take   = i_enable && !i_release && (step_r == STEP_PAIR_NEXT) && late_result;
  assign o_gen_load      = gen_load;
  assign o_gen_cmd       = gen_cmd;
  assign o_acq_load      = acq_load;
  assign o_acq_cmd       = acq_cmd;
  assign o_detect_start  = detect_start_r;
  assign o_handoff_start = handoff_start_r;
  assign o_chosen        = chosen_r;
  assign o_finger_cmd    = finger_cmd_r;
  assign o_discard       = discard_r;
  assign o_pre_load      = acq_load && (step_r == STEP_PRE_HOLD);
  assign o_pre_lead      = pre_lead_r;
  assign o_pre_run       = pre_run_r;
  assign o_assigned      = assigned_r;
  assign o_main_set      = main_set || promote_take || flank_take;
  assign o_main          = main_set ? strongest : promote_r ? promote_finger_r : flank_finger_r;
  assign o_check         = check_r;
  assign o_erase         = faded_r || (tail_r != '0);
  assign o_stamp_hold    = faded_r || flank_moved_r;
  assign o_main_moved    = moved_r && (moved_finger_r == main_r);

`ifndef SYNTHESIS
  a_erase_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) faded_r |-> check_r)
  else $error("snf_dwell_path: symbols erased with no fade check open");

  a_flank_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flank_take |=> o_finger_cmd.release_valid && !o_finger_cmd.assign_valid)
  else $error("snf_dwell_path: flank finger not released with the move of the main role");

  a_move_main :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flank_take |=> main_r == flank_finger_r)
  else $error("snf_dwell_path: main role not on finger %0d after the move", flank_finger_r);

  a_one_finger_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_finger_cmd.assign_valid && o_finger_cmd.release_valid))
  else $error("snf_dwell_path: assign and release in one cycle");

  a_gen_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gen_load |-> !i_gen_busy)
  else $error("snf_dwell_path: generator command loaded into a full slot");

  a_main_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && !i_release |-> assigned_r[main_r])
  else $error("snf_dwell_path: main finger %0d is not assigned during a path search", main_r);

  // Track the compare of the running search, because a release leaves its result to come later
  logic compare_open_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_release) compare_open_r <= 1'b0;
    else if (compare_start_r) compare_open_r <= 1'b1;
    else if (compare_taken) compare_open_r <= 1'b0;
  end

  a_compare_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compare_done && compare_open_r && !held && !i_release |-> compare_taken)
  else
    $error("snf_dwell_path: compare result in step %s, which does not wait for it", step_r.name());

  a_compare_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compare_done && compare_open_r && held |=> compare_taken || i_release)
  else $error("snf_dwell_path: compare result of a held cycle dropped in step %s", step_r.name());
`endif

endmodule
