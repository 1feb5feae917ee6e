// Acquisition run sequencer and command queue

module snf_acq_seq
  import snf_pkg::*;
#(
    localparam int CHIPS_W  = OFFSET_W + 1,
    localparam int ANCHOR_W = SF_W + 1,
    localparam int SLOT_W   = 4,
    localparam int SF_LOG_W = 3,
    localparam int FILL_W   = $clog2(2 * ACQ_CHIPS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration, of which only the acquisition and code fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t               i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [INDEX_W-1:0] i_index,

    // Run command
    input  acq_cmd_t i_cmd,
    input  logic     i_cmd_valid,
    output logic     o_cmd_ready,
    input  logic     i_abort,

    // Filter evaluations of the newest samples
    input  logic                i_eval,
    input  logic                i_lag,
    input  logic [ INDEX_W-1:0] i_newest_index,
    input  logic [ INDEX_W-1:0] i_eval_index,
    output logic                o_rewind,
    output logic                o_step,
    output logic                o_run_end,
    output logic                o_first,
    output logic                o_last,
    output logic [OFFSET_W-1:0] o_offset,
    output logic [         3:0] o_in_shift,
    input  logic [  FILL_W-1:0] i_fill,

    // Reference
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_chip_t                    i_ref_code,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_ref_ready,
    input  logic       [CODE_PHASE_W-1:0] i_ref_phase,
    input  logic       [CODE_PHASE_W-1:0] i_fetched_epoch,
    input  logic                          i_anchor_valid,
    input  logic       [    ANCHOR_W-1:0] i_anchor_chips,
    output logic                          o_ref_load,
    output logic       [     CHIPS_W-1:0] o_load_length,
    output logic       [     CHIPS_W-1:0] o_load_live,
    output logic       [CODE_PHASE_W-1:0] o_period,
    output logic                          o_ref_advance,
    output logic       [      OFFSET_W:0] o_advance_chips,
    output logic                          o_ref_anchor,
    output logic       [    ANCHOR_W-1:0] o_anchor_min,
    output logic                          o_ref_swap,
    output logic                          o_slots,
    output logic       [      SLOT_W-1:0] o_slot,
    output logic       [    SF_LOG_W-1:0] o_sf_log,

    // Run settings for the cells and the peak list
    output logic  [          4:0] o_segments,
    output logic  [          4:0] o_mag_shift,
    output logic                  o_path,
    output logic                  o_verify,
    output logic  [NUM_PEAKS-1:0] o_verify_mask,
    output cell_t [NUM_PEAKS-1:0] o_verify_location,

    // Result of the finished run
    input  logic                        i_peaks_done,
    output acq_run_e                    o_result_mode,
    output logic     [     INDEX_W-1:0] o_result_start,
    output logic     [CODE_PHASE_W-1:0] o_result_ref
);

  localparam int START_SHORT = 16;
  localparam int START_LONG = 576;
  localparam logic [INDEX_W-1:0] START_SHORT_INDEX = INDEX_W'(START_SHORT);
  localparam logic [INDEX_W-1:0] START_LONG_INDEX = INDEX_W'(START_LONG);
  localparam int SLIP_W = 26;
  localparam int SLIP_FRACTION = 24;
  localparam int SEGMENTS_W = 5;
  localparam int GAP_W = ANCHOR_W + 1;
  localparam int LEAD_MIN = 8;
  // Extra requantization shifts of path runs, one bit more for the preamble run's carrier cells
  localparam int PATH_SHIFT = 2;
  localparam int CARRIER_SHIFT = 3;
  localparam logic [3:0] IN_SHIFT_MAX = 4'd11;
  // Offsets a queued verify leaves before the dwell ends, for its extra N/2 chips of reference
  localparam int QUEUE_MARGIN = 4;
  localparam logic [SLIP_FRACTION-1:0] SLIP_HALF = 24'h80_0000;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_FETCH  = 3'd1,
    ST_START  = 3'd2,
    ST_RUN    = 3'd3,
    ST_FINISH = 3'd4
  } state_e;

  typedef enum logic [1:0] {
    REF_PERIODIC  = 2'd0,
    REF_TRIGGERED = 2'd1,
    REF_PATH      = 2'd2,
    REF_SLOTS     = 2'd3
  } ref_kind_e;

  state_e state_r;
  logic accept;
  logic start;
  logic enqueue;

  // Run setup, from idle or from the queue
  ref_kind_e kind;
  ref_kind_e kind_r;
  acq_run_e mode_r;
  logic stream_r;
  logic [NUM_PEAKS-1:0] verify_mask_r;
  cell_t [NUM_PEAKS-1:0] verify_location_r;
  logic [SEGMENTS_W-1:0] segments_r;
  logic [OFFSET_W:0] window_r;
  logic [OFFSET_W:0] queue_limit_r;
  logic [4:0] mag_shift_r;
  logic signed [SLIP_W-1:0] slip_r;
  logic [CODE_PHASE_W-1:0] period_r;
  logic [CHIPS_W-1:0] length_r;
  logic [CHIPS_W-1:0] live_r;
  logic [ANCHOR_W-1:0] anchor_min_r;
  logic [ACQ_DWELLS_W-1:0] dwells_last_r;
  logic [OFFSET_W:0] window_last_r;
  logic [INDEX_W-1:0] accept_index_r;
  logic long_start_r;
  logic hold_first_r;
  logic timed_r;
  logic [INDEX_W-1:0] start_index_r;
  logic [INDEX_W-1:0] target_r;
  logic [INDEX_W-1:0] target_next_r;

  logic held_valid_r;
  ref_kind_e held_kind_r;
  logic [SEGMENTS_W-1:0] held_segments_r;
  logic [CODE_PHASE_W-1:0] held_period_r;
  logic reuse;
  logic load;
  logic hold_first;
  logic [CHIPS_W-1:0] length;
  logic [CHIPS_W-1:0] live;
  logic [ANCHOR_W-1:0] anchor_min;
  logic slots;
  logic [SF_LOG_W-1:0] sf_log;
  logic [SF_LOG_W-1:0] sf_log_r;
  logic [SLOT_W-1:0] slot_r;
  logic path_kind;

  logic ref_load;
  logic ref_advance;
  logic ref_anchor;
  logic ref_swap;

  // Queue of one command behind an open run
  logic queue_valid_r;
  // Timing fields of a queued command are not used
  /* verilator lint_off UNUSEDSIGNAL */
  acq_cmd_t queue_cmd_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_now_r;
  logic result_pending_r;
  logic open_ready;
  logic [OFFSET_W:0] offset_r;

  // Take a run from idle only when the delay line will hold 2M fresh samples at its first dwell
  logic fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fresh_r <= 1'b0;
    else
      fresh_r <= (FILL_W + 1)'(i_fill) + (FILL_W + 1)'(START_LONG) >= (FILL_W + 1)'({length, 1'b0});
  end

  assign path_kind = (kind_r == REF_PATH) || (kind_r == REF_SLOTS);
  assign open_ready = (state_r == ST_RUN) && !path_kind && !queue_valid_r &&
      i_ref_ready && !result_pending_r && (offset_r < queue_limit_r);
  assign o_cmd_ready = ((state_r == ST_IDLE) && i_ref_ready && fresh_r) || open_ready;
  assign accept = i_cmd_valid && o_cmd_ready;
  assign start = accept && (state_r == ST_IDLE);
  assign enqueue = accept && (state_r != ST_IDLE);

  // Find a spreading factor of 4 to 64 chips that divides N/2, which gives every segment whole
  // symbols and keeps the symbol boundaries in place when the reference advances N/2 chips
  always_comb begin
    sf_log = '0;
    for (int e = 2; e <= 6; e++) begin
      if (i_cfg.sf == SF_W'(1 << e)) sf_log = SF_LOG_W'(e);
    end
    slots = (sf_log != '0) && ((i_cfg.acq_window[6:1] & (i_cfg.sf[5:0] - 6'd1)) == '0);
  end

  // Choose the reference for a run from idle
  always_comb begin
    kind = REF_PERIODIC;
    if (i_cmd.mode == ACQ_RUN_PATH) kind = (slots && !i_cmd.whole) ? REF_SLOTS : REF_PATH;
    else if (i_cfg.triggered) kind = REF_TRIGGERED;
    reuse = held_valid_r && (held_kind_r == kind) && (kind != REF_PATH) && (kind != REF_SLOTS) &&
        (held_segments_r == i_cfg.acq_segments) && (held_period_r == i_cfg.code_period) &&
        (i_ref_code.epoch == i_fetched_epoch);
    load = !reuse;
    hold_first = reuse && (kind == REF_PERIODIC) && i_cmd.new_round;
    length = CHIPS_W'(i_cfg.acq_segments) << $clog2(ACQ_SEGMENT_CHIPS);
    live = length;
    if (kind == REF_PATH && !i_cmd.whole && i_cfg.sf < SF_W'(length)) live = CHIPS_W'(i_cfg.sf);
    anchor_min = ANCHOR_W'(i_cfg.acq_window >> 1);
    if ((length >> 3) > CHIPS_W'(i_cfg.acq_window >> 1)) anchor_min = ANCHOR_W'(length >> 3);
  end

  // Dwell sequencing
  logic [ACQ_DWELLS_W-1:0] dwell_r;
  logic [SLIP_FRACTION-1:0] slip_frac_r;
  logic gap_r;
  logic gap_known_r;
  logic [GAP_W-1:0] gap_count_r;
  logic [GAP_W-1:0] gap_target_r;
  logic signed [1:0] move_r;
  logic swapped_r;
  logic gap_open;
  logic step;
  logic step_start;
  logic window_end;
  logic last_dwell;
  logic boundary;
  logic run_end;
  logic takeover;
  logic next_round;
  logic finish;
  logic go_on;
  logic hold;
  logic signed [SLIP_W-1:0] slip_sum;
  logic move_later;
  logic move_earlier;
  logic signed [1:0] move;
  logic [GAP_W-1:0] path_gap;
  logic path_rewind;
  logic rewind;
  logic more_dwells;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r <= REF_PERIODIC;
      mode_r <= ACQ_RUN_SEARCH;
      stream_r <= 1'b0;
      dwells_last_r <= '0;
      window_last_r <= '0;
      accept_index_r <= '0;
      long_start_r <= 1'b0;
      hold_first_r <= 1'b0;
      timed_r <= 1'b0;
      start_index_r <= '0;
      verify_mask_r <= '0;
      verify_location_r <= '0;
      segments_r <= SEGMENTS_W'(1);
      window_r <= '0;
      queue_limit_r <= '0;
      mag_shift_r <= '0;
      slip_r <= '0;
      period_r <= '0;
      length_r <= '0;
      live_r <= '0;
      anchor_min_r <= '0;
      sf_log_r <= '0;
    end else if (start) begin
      kind_r <= kind;
      mode_r <= i_cmd.mode;
      stream_r <= i_cmd.stream;
      dwells_last_r <= i_cmd.dwells - ACQ_DWELLS_W'(1);
      window_last_r <= i_cfg.acq_window - CHIPS_W'(1);
      accept_index_r <= i_index;
      long_start_r <= load;
      hold_first_r <= hold_first;
      timed_r <= i_cmd.timed;
      start_index_r <= i_cmd.start_index;
      verify_mask_r <= i_cmd.verify_mask;
      verify_location_r <= i_cmd.verify_location;
      segments_r <= i_cfg.acq_segments;
      window_r <= i_cfg.acq_window;
      queue_limit_r <= i_cfg.acq_window - (i_cfg.acq_window >> 2) - CHIPS_W'(QUEUE_MARGIN);
      mag_shift_r <= i_cfg.acq_mag_shift;
      slip_r <= SLIP_W'(i_cfg.acq_slip);
      period_r <= i_cfg.code_period;
      length_r <= length;
      live_r <= live;
      anchor_min_r <= anchor_min;
      sf_log_r <= sf_log;
    end else if (takeover && !i_abort) begin
      mode_r <= queue_cmd_r.mode;
      stream_r <= queue_cmd_r.stream;
      dwells_last_r <= queue_cmd_r.dwells - ACQ_DWELLS_W'(1);
      verify_mask_r <= queue_cmd_r.verify_mask;
      verify_location_r <= queue_cmd_r.verify_location;
    end
  end

  // Queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      queue_valid_r <= 1'b0;
      queue_cmd_r   <= '0;
      queue_now_r   <= 1'b0;
    end else if (enqueue) begin
      queue_valid_r <= 1'b1;
      queue_cmd_r   <= i_cmd;
      queue_now_r   <= (mode_r == ACQ_RUN_SEARCH) && (i_cmd.mode == ACQ_RUN_VERIFY);
    end else if (takeover) begin
      queue_valid_r <= 1'b0;
    end
  end

  // Index of the first dwell's offset 0, ready one cycle after acceptance
  logic [INDEX_W-1:0] lead_r;
  logic [1:0] fetch_age_r;
  logic retarget;
  logic retargeted_r;
  logic late;

  assign retarget = (state_r == ST_FETCH) && i_ref_ready && (fetch_age_r == 2'd3) && late &&
      !retargeted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_age_r  <= '0;
      retargeted_r <= 1'b0;
    end else if (state_r != ST_FETCH) begin
      fetch_age_r  <= '0;
      retargeted_r <= 1'b0;
    end else begin
      if (fetch_age_r != 2'd3) fetch_age_r <= fetch_age_r + 2'd1;
      if (retarget) retargeted_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r <= '0;
      target_next_r <= '0;
      lead_r <= '0;
    end else begin
      lead_r <= target_r - i_newest_index;
      if (retarget) begin
        target_r <= i_newest_index + INDEX_W'(LEAD_MIN);
        target_next_r <= i_newest_index + INDEX_W'(LEAD_MIN + 1);
      end else if (state_r != ST_START && !retargeted_r) begin
        target_r <= timed_r ? start_index_r :
            accept_index_r + (long_start_r ? START_LONG_INDEX : START_SHORT_INDEX);
        target_next_r <= timed_r ? start_index_r + INDEX_W'(1) :
            accept_index_r + (long_start_r ? START_LONG_INDEX + INDEX_W'(1) :
                                             START_SHORT_INDEX + INDEX_W'(1));
      end
    end
  end

  // A start that the reference missed moves to a few samples ahead
  assign late = lead_r[INDEX_W-1] || (lead_r < INDEX_W'(LEAD_MIN));

  assign step_start = (state_r == ST_START) && i_eval &&
      (i_newest_index == (i_lag ? target_next_r : target_r));
  assign gap_open = gap_known_r && swapped_r && (gap_count_r >= gap_target_r);
  assign step = step_start || ((state_r == ST_RUN) && i_eval && (!gap_r || gap_open));
  assign window_end = (offset_r == window_last_r);
  assign last_dwell = (dwell_r == dwells_last_r);
  assign boundary = step && window_end;
  assign run_end = boundary && last_dwell;
  assign takeover = boundary && queue_valid_r && (queue_now_r || last_dwell);
  assign next_round = run_end && !takeover && stream_r;
  assign finish = run_end && !takeover && !stream_r;
  assign go_on = boundary && !finish;
  assign hold = next_round || (takeover && (queue_cmd_r.mode == ACQ_RUN_SEARCH) &&
                               queue_cmd_r.new_round);
  assign more_dwells = ((dwell_r + ACQ_DWELLS_W'(1)) != dwells_last_r);

  // Integrate the code-rate slip, move the window when a whole offset is crossed. The integral
  // starts at one half, so the window follows the drift rounded to the nearest offset.
  assign slip_sum = $signed({2'b00, slip_frac_r}) + slip_r;
  assign move_later = !slip_sum[SLIP_W-1] && slip_sum[SLIP_FRACTION];
  assign move_earlier = slip_sum[SLIP_W-1];
  assign move = move_later ? 2'sd1 : (move_earlier ? -2'sd1 : 2'sd0);

  // Path dwells lie 2A samples apart, A chips from one symbol boundary to the next
  assign path_gap = GAP_W'({i_anchor_chips, 1'b0}) - GAP_W'(window_r);
  assign path_rewind = (kind_r == REF_PATH) && i_anchor_valid && (path_gap == '0);
  assign rewind = go_on && move_earlier && ((kind_r != REF_PATH) || path_rewind);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || start) begin
      offset_r <= '0;
      dwell_r <= '0;
      gap_r <= 1'b0;
      gap_known_r <= 1'b0;
      gap_count_r <= '0;
      gap_target_r <= '0;
      move_r <= '0;
      swapped_r <= 1'b1;
    end else if (step) begin
      gap_r <= 1'b0;
      if (window_end) begin
        offset_r <= '0;
        dwell_r <= (takeover || next_round) ? '0 : dwell_r + ACQ_DWELLS_W'(1);
        gap_r <= !finish;
        gap_count_r <= '0;
        move_r <= move;
        if (kind_r != REF_PATH || path_rewind) begin
          gap_known_r  <= 1'b1;
          gap_target_r <= GAP_W'(move_later);
        end else if (i_anchor_valid) begin
          gap_known_r  <= 1'b1;
          gap_target_r <= path_gap + GAP_W'(move);
        end else begin
          gap_known_r <= 1'b0;
        end
        swapped_r <= (kind_r != REF_PATH) || i_ref_ready;
      end else begin
        offset_r <= offset_r + CHIPS_W'(1);
      end
    end else begin
      if ((state_r == ST_RUN) && i_eval && gap_r) gap_count_r <= gap_count_r + GAP_W'(1);
      if (gap_r && !gap_known_r && i_anchor_valid) begin
        gap_known_r  <= 1'b1;
        gap_target_r <= path_gap + GAP_W'(move_r);
      end
      if (gap_r && !swapped_r && i_ref_ready) swapped_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || start) slip_frac_r <= SLIP_HALF;
    else if (boundary) slip_frac_r <= slip_sum[SLIP_FRACTION-1:0];
  end

  // Run state
  logic fetch_swap;

  assign fetch_swap = (state_r == ST_FETCH) && i_ref_ready && (fetch_age_r == 2'd3) &&
      (!late || retargeted_r) && !i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE:   if (start) state_r <= ST_FETCH;
        ST_FETCH:  if (fetch_swap) state_r <= ST_START;
        ST_START:  if (step_start) state_r <= ST_RUN;
        ST_RUN:    if (finish) state_r <= ST_FINISH;
        ST_FINISH: if (i_peaks_done) state_r <= ST_IDLE;
        default:   state_r <= ST_IDLE;
      endcase
    end
  end

  // Held reference between runs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      held_valid_r <= 1'b0;
      held_kind_r <= REF_PERIODIC;
      held_segments_r <= '0;
      held_period_r <= '0;
    end else if (start) begin
      held_valid_r <= 1'b0;
    end else if ((state_r == ST_FINISH) && i_peaks_done) begin
      held_valid_r <= !path_kind;
      held_kind_r <= kind_r;
      held_segments_r <= segments_r;
      held_period_r <= period_r;
    end
  end

  // Reference operations. The first dwell of a new round keeps the reference of the round before,
  // so the hypotheses move back by N/2 chips, and a verify behind a search round fetches N/2
  // extra chips, so it takes over with the hypotheses of the round before.
  logic path_swap_late;

  assign path_swap_late = (kind_r == REF_PATH) && (state_r == ST_RUN) && gap_r && !swapped_r &&
      i_ref_ready && !step && !i_abort;
  assign ref_load = start && load && !i_abort;
  assign ref_advance = !i_abort && ((kind_r == REF_PERIODIC) || (kind_r == REF_SLOTS)) &&
      ((fetch_swap && !hold_first_r) || (go_on && !hold) ||
       (enqueue && (mode_r == ACQ_RUN_SEARCH) && (i_cmd.mode == ACQ_RUN_VERIFY)));
  assign ref_anchor = !i_abort && (kind_r == REF_PATH) &&
      ((fetch_swap && (dwells_last_r != '0)) || (go_on && i_ref_ready && more_dwells) ||
       (path_swap_late && (dwell_r != dwells_last_r)));
  assign ref_swap = !i_abort && ((fetch_swap && !hold_first_r) ||
                               (go_on && (kind_r == REF_PERIODIC) && !hold) ||
                               (go_on && (kind_r == REF_SLOTS)) ||
                               (go_on && (kind_r == REF_PATH) && i_ref_ready) || path_swap_late);

  // Step the symbol slot at every swap, so the dwells that see the same chips use other symbols
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      slot_r <= '0;
    end else if (ref_swap) begin
      slot_r <= (slot_r + SLOT_W'(1)) & SLOT_W'(6'd63 >> sf_log_r);
    end
  end

  // Start and reference of every dwell
  logic dwell_begin;
  logic [INDEX_W-1:0] dwell_start_r;
  logic [CODE_PHASE_W-1:0] dwell_ref_r;

  assign dwell_begin = step && (offset_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dwell_start_r <= '0;
      dwell_ref_r   <= '0;
    end else if (dwell_begin) begin
      dwell_start_r <= i_eval_index;
      dwell_ref_r   <= i_ref_phase;
    end
  end

  // Last dwell of a finished run, until its result leaves
  acq_run_e result_mode_r;
  logic [INDEX_W-1:0] result_start_r;
  logic [CODE_PHASE_W-1:0] result_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      result_pending_r <= 1'b0;
      result_mode_r <= ACQ_RUN_SEARCH;
      result_start_r <= '0;
      result_ref_r <= '0;
    end else if (run_end) begin
      result_pending_r <= 1'b1;
      result_mode_r <= mode_r;
      result_start_r <= dwell_start_r;
      result_ref_r <= dwell_ref_r;
    end else if (i_peaks_done) begin
      result_pending_r <= 1'b0;
    end
  end

  // Requantize the samples of path runs more coarsely, from the acceptance of a path run to that
  // of another run
  // The whole-window run gives the carrier check its cells, and at the AGC target a clamp two
  // bits coarser than the search still turns their estimates toward the word in use. The other
  // path runs judge energies and delays, which the finer scale serves better.
  logic path_scale_r;
  logic carrier_scale_r;
  logic [4:0] path_in_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      path_scale_r <= 1'b0;
      carrier_scale_r <= 1'b0;
    end else if (start) begin
      path_scale_r <= (kind == REF_PATH) || (kind == REF_SLOTS);
      carrier_scale_r <= i_cmd.whole;
    end
  end

  assign path_in_shift = 5'(i_cfg.acq_in_shift) + (carrier_scale_r ? 5'(CARRIER_SHIFT) :
      5'(PATH_SHIFT));
  assign o_in_shift = !path_scale_r ? i_cfg.acq_in_shift :
      (path_in_shift > 5'(IN_SHIFT_MAX)) ? IN_SHIFT_MAX : path_in_shift[3:0];

  assign o_rewind = rewind;
  assign o_step = step;
  assign o_run_end = run_end;
  assign o_first = (dwell_r == '0);
  assign o_last = last_dwell;
  assign o_offset = offset_r[OFFSET_W-1:0];
  assign o_ref_load = ref_load;
  assign o_load_length = start ? length : length_r;
  assign o_load_live = start ? live : live_r;
  assign o_period = start ? i_cfg.code_period : period_r;
  assign o_ref_advance = ref_advance;
  assign o_advance_chips = window_r >> 1;
  assign o_ref_anchor = ref_anchor;
  assign o_anchor_min = anchor_min_r;
  assign o_ref_swap = ref_swap;
  assign o_slots = (kind_r == REF_SLOTS);
  assign o_slot = slot_r;
  assign o_sf_log = sf_log_r;
  assign o_segments = segments_r;
  assign o_mag_shift = mag_shift_r;
  assign o_path = path_kind;
  assign o_verify = (mode_r == ACQ_RUN_VERIFY);
  assign o_verify_mask = verify_mask_r;
  assign o_verify_location = verify_location_r;
  assign o_result_mode = result_mode_r;
  assign o_result_start = result_start_r;
  assign o_result_ref = result_ref_r;

`ifndef SYNTHESIS
  a_queue_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_FINISH) |-> !queue_valid_r)
  else $error("snf_acq_seq: queued command dropped at the end of a run");

  a_fresh_first_dwell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   step_start |-> ((FILL_W + 1)'(i_fill) >= (FILL_W + 1)'({length_r, 1'b0})))
  else $error("snf_acq_seq: first dwell with %0d fresh samples in the delay line", i_fill);

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_end |-> !result_pending_r)
  else $error("snf_acq_seq: run ended while the result of the one before was pending");

  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peaks_done |-> result_pending_r)
  else $error("snf_acq_seq: result without a finished run");

  a_reference_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_FETCH) && !timed_r |-> !retarget)
  else $error("snf_acq_seq: first dwell reached before its reference was loaded");

  a_timed_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_FETCH) && timed_r |-> !retarget)
  else $warning("snf_acq_seq: start_index %0d passed before the reference was loaded", target_r);

  a_gap_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_RUN) && gap_r && gap_known_r |-> (gap_count_r <= gap_target_r))
  else $error("snf_acq_seq: path dwell reference not ready at its start");

  a_generator_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ref_advance && !start |-> (i_ref_code.epoch == i_fetched_epoch))
  else $error("snf_acq_seq: acquisition generator moved during a run");

  a_queue_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   enqueue |-> ((i_cmd.mode == ACQ_RUN_VERIFY) && (kind_r == REF_PERIODIC)) ||
                   ((i_cmd.mode == ACQ_RUN_SEARCH) && (mode_r == ACQ_RUN_SEARCH)))
  else $error("snf_acq_seq: only a periodic verify, or a search behind a search, can be queued");

  a_queue_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   enqueue |-> (i_cfg.acq_segments == segments_r) &&
                   (i_cfg.acq_window == window_r) && (i_cfg.code_period == period_r) &&
                   (i_cfg.triggered == (kind_r == REF_TRIGGERED)))
  else $error("snf_acq_seq: queued command with another acquisition configuration");

  a_stream_periodic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && i_cmd.stream |-> (i_cmd.mode == ACQ_RUN_SEARCH))
  else $error("snf_acq_seq: only a search can stream");

  a_path_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start && (i_cmd.mode == ACQ_RUN_PATH) && !i_cmd.whole |->
                   (i_ref_code.chip_in_sym == '0))
  else
    $error(
        "snf_acq_seq: path run started with GEN_ACQ at chip %0d of its symbol",
        i_ref_code.chip_in_sym
    );

  a_window_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start |-> (i_cfg.acq_window >= 12'd64) && (i_cfg.acq_window <= 12'd2048) &&
                   (i_cfg.acq_window[2:0] == 3'd0))
  else $error("snf_acq_seq: acq_window %0d is not a multiple of 8 in 64..2048", i_cfg.acq_window);

  a_segments_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start |-> (i_cfg.acq_segments >= 5'd1) && (i_cfg.acq_segments <= 5'd16))
  else $error("snf_acq_seq: acq_segments %0d outside 1..16", i_cfg.acq_segments);

  a_dwells_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept |-> (i_cmd.dwells >= 10'd1) && (i_cmd.dwells <= 10'd512))
  else $error("snf_acq_seq: %0d dwells outside 1..512", i_cmd.dwells);

  a_slip_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> ($signed(
      i_cfg.acq_slip
  ) < 32'sh0100_0000) && ($signed(
      i_cfg.acq_slip
  ) > -32'sh0100_0000))
  else $error("snf_acq_seq: acq_slip %0d is not below one offset per dwell", i_cfg.acq_slip);

  a_period_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start |-> (i_cfg.code_period >= CODE_PHASE_W'(2)))
  else $error("snf_acq_seq: code_period %0d below 2", i_cfg.code_period);

  a_path_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start && (i_cmd.mode == ACQ_RUN_PATH) |-> (i_cfg.sf != '0))
  else $error("snf_acq_seq: path mode needs a spreading factor");

  a_whole_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && i_cmd.whole |-> (i_cmd.mode == ACQ_RUN_PATH) && (i_cmd.dwells == 10'd1))
  else $error("snf_acq_seq: a whole reference is only for a path run of one dwell");

  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept |-> (i_cmd.mode != acq_run_e'(2'd3)))
  else $error("snf_acq_seq: unknown run mode");

  // Bound the samples from taking a path run to its result. The first dwell starts within the
  // timed lead, the long start and the load, and every later dwell less than 2 (anchor_min + 2 SF)
  // + 1 samples after the one before.
  localparam int RETURN_MARGIN = START_LONG + 2 * ACQ_CHIPS + 64;

  logic               path_open_r;
  logic [INDEX_W-1:0] path_deadline_r;
  logic [INDEX_W-1:0] path_lead;
  logic [INDEX_W-1:0] path_dwell_span;
  logic [INDEX_W-1:0] path_left;

  assign path_lead = i_cmd.timed ? i_cmd.start_index - i_index : '0;
  assign path_dwell_span = INDEX_W'(2) * (INDEX_W'(anchor_min) + INDEX_W'(2) * INDEX_W'(i_cfg.sf)) +
      INDEX_W'(1);
  assign path_left = path_deadline_r - i_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      path_open_r <= 1'b0;
      path_deadline_r <= '0;
    end else if (start) begin
      path_open_r <= (i_cmd.mode == ACQ_RUN_PATH);
      path_deadline_r <= i_index + (path_lead[INDEX_W-1] ? '0 : path_lead) +
          INDEX_W'(RETURN_MARGIN) + INDEX_W'(i_cmd.dwells) * path_dwell_span;
    end else if ((state_r == ST_FINISH) && i_peaks_done) begin
      path_open_r <= 1'b0;
    end
  end

  a_path_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) path_open_r |-> !path_left[INDEX_W-1])
  else
    $error(
        "snf_acq_seq: path run taken at sample %0d has no result by sample %0d",
        accept_index_r,
        path_deadline_r
    );
`endif

endmodule
