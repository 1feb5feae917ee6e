// Burst framing

module snf_burst
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration, controls and channel state
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                         i_cfg,
    input ctrl_t                        i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [INDEX_W-1:0] i_index,
    input channel_state_e               i_state,
    input logic                         i_stamp_hold,
    /* verilator lint_off UNUSEDSIGNAL */
    input dwell_event_t                 i_dwell_event,
    /* verilator lint_on UNUSEDSIGNAL */

    // Symbol unit
    input hyp_decision_t  i_hyp,
    input data_decision_t i_data,

    // Fingers and carrier
    input finger_status_t [NUM_FINGERS-1:0] i_finger_status,
    input logic           [   FINGER_W-1:0] i_main_finger,
    input logic           [     FREQ_W-1:0] i_freq,

    // Timing commands and events
    output timing_cmd_t  o_timing_cmd,
    output burst_event_t o_event,

    // Output unit
    output burst_open_t o_open,
    output soft_symbol_t o_soft,
    output report_word_t o_report,
    output logic [SEQ_W-1:0] o_seq,
    /* verilator lint_off UNUSEDSIGNAL */
    input out_status_t i_out_status
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int CORR_W = 14;
  localparam int ERR_W = 8;
  localparam int COUNT_W = HYP_W + 1;
  localparam int SNR_W = 16;
  localparam int SETTLE_MIN = 4;
  // The output unit counts a data symbol 2 cycles after its decision arrives
  localparam int HOLD_SETTLE = 1;
  localparam int SETTLE_W = 3;
  localparam int STAMP_WAIT = 1024;
  localparam int STAMP_WAIT_W = $clog2(STAMP_WAIT + 1);
  localparam int REPORT_INDEX_W = $clog2(REPORT_WORDS);
  localparam int ERASURE_W = 32;
  // Cycles from the end event to the first report word. The time stamp can still run one
  // calculation and have one more waiting, of at most 54 cycles each.
  localparam int REPORT_DELAY = 128;
  localparam int REPORT_WAIT = REPORT_DELAY - 8;
  // Cycles after the main finger enters the new frame in which another finger can still deliver
  // a chip with the old symbol flags (28 in the symbol unit guide)
  localparam int FRAME_SETTLE = 32;
  localparam int FRAME_SETTLE_W = $clog2(FRAME_SETTLE + 1);
  // Main-finger chips past the end after which a finger that has not passed it is taken as off
  // the burst, twice the largest PATH.WINDOW
  localparam int TAIL_CHIPS = 64;
  localparam int TAIL_CHIPS_W = $clog2(TAIL_CHIPS + 1);
  // Hypotheses either side of the energy peak whose match is taken whatever the peak decides
  localparam int NEAR_HYPS = 3;

  typedef enum logic [2:0] {
    BURST_IDLE,
    BURST_UW,
    BURST_DATA,
    BURST_HOLD,
    BURST_SETTLE,
    BURST_FINISH,
    BURST_REPORT
  } burst_state_e;

  typedef enum logic [1:0] {
    END_COMPLETE,
    END_UW_MISS,
    END_REACQ,
    END_ABORT
  } end_kind_e;

  burst_state_e                        state_r;
  end_kind_e                           end_kind_r;
  logic           [         SEQ_W-1:0] next_seq_r;
  logic           [         SEQ_W-1:0] seq_r;
  logic           [              15:0] symbol_count_r;
  logic                                choosing_r;
  logic                                extending_r;
  logic           [       COUNT_W-1:0] remaining_r;
  logic           [         HYP_W-1:0] best_hyp_r;
  logic           [   SYM_INDEX_W-1:0] best_symbol_r;
  logic signed    [        CORR_W-1:0] best_corr_r;
  logic           [        FREQ_W-1:0] best_freq_r;
  logic           [         ERR_W-1:0] fewest_r;
  logic           [        CORR_W-1:0] peak_energy_r;
  logic           [         HYP_W-1:0] peak_hyp_r;
  logic                                peak_match_r;
  logic                                best_near_r;
  logic                                later_valid_r;
  logic           [         HYP_W-1:0] later_hyp_r;
  logic           [   SYM_INDEX_W-1:0] later_symbol_r;
  logic signed    [        CORR_W-1:0] later_corr_r;
  logic           [         ERR_W-1:0] later_errors_r;
  logic           [        FREQ_W-1:0] later_freq_r;
  logic                                extend_allowed_r;
  logic           [        FREQ_W-1:0] freq_r;
  logic                                uw_found_r;
  logic           [DATA_SYMBOLS_W-1:0] data_count_r;
  logic           [DATA_SYMBOLS_W-1:0] last_index_r;
  logic           [     ERASURE_W-1:0] erasures_r;
  logic           [   NUM_FINGERS-1:0] fingers_r;
  logic           [      SETTLE_W-1:0] settle_r;
  logic           [  STAMP_WAIT_W-1:0] hold_r;
  logic           [REPORT_INDEX_W-1:0] report_index_r;
  report_status_e                      status_r;
  trunc_code_e                         trunc_r;
  logic           [DATA_SYMBOLS_W-1:0] delivered_r;

  timing_cmd_t                         timing_r;
  burst_event_t                        event_r;
  burst_open_t                         open_r;
  soft_symbol_t                        soft_r;
  report_word_t                        report_r;
  logic                                snr_clear_r;
  logic                                snr_start_r;
  logic                                stamp_clear_r;
  logic                                stamp_arm_r;

  // Correlator
  logic                                uw_valid;
  logic           [         HYP_W-1:0] uw_hyp;
  logic           [   SYM_INDEX_W-1:0] uw_sym_index;
  logic                                uw_match;
  logic signed    [        CORR_W-1:0] uw_corr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [         ERR_W-1:0] uw_errors;
  logic           [        CORR_W-1:0] uw_energy;
  hyp_decision_t                       hyp_gated;

  // SNR and time stamp
  logic                                snr_done;
  logic signed    [         SNR_W-1:0] snr;
  logic                                stamp_framed;
  logic                                stamp_valid;
  logic                                stamp_done;
  logic                                stamp_freeze;
  logic                                stamp_settled;
  logic           [      FINGER_W-1:0] end_main_r;
  logic           [      FINGER_W-1:0] stamp_main;
  logic           [       STAMP_W-1:0] stamp;
  logic           [        FINE_W-1:0] stamp_fine;
  logic           [  CODE_PHASE_W-1:0] stamp_phase;

  // Decisions of this cycle
  /* verilator lint_off UNUSEDSIGNAL */
  finger_status_t                      main_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                main_symbol;
  logic           [       COUNT_W-1:0] choice_window;
  logic           [       COUNT_W-1:0] symbol_hyps;
  logic                                window_match;
  logic                                better;
  logic           [         ERR_W-1:0] window_fewest;
  logic                                window_end;
  logic           [       COUNT_W-1:0] near_wrap;
  logic                                new_near_peak;
  logic                                best_near_new;
  logic                                peak_above;
  logic                                peak_match;
  logic                                best_near;
  logic                                reject;
  logic                                extend;
  logic                                later_better;
  logic                                later_end;
  logic                                take_later;
  logic                                found;
  logic           [         HYP_W-1:0] found_hyp;
  logic           [   SYM_INDEX_W-1:0] found_symbol;
  logic           [        FREQ_W-1:0] found_freq;
  logic                                data_take;
  logic                                data_last;
  logic                                channel_lost;
  logic                                cut_abort;
  logic                                cut_reacq;
  logic                                burst_open;
  logic                                start_now;
  logic           [        AXIS_W-1:0] report_word;

  // Chips of the last data symbol still on the air
  logic                                framed_r;
  logic                                framed;
  logic           [FRAME_SETTLE_W-1:0] frame_age_r;
  logic           [   NUM_FINGERS-1:0] past_end_r;
  logic           [   NUM_FINGERS-1:0] past_end;
  logic           [   NUM_FINGERS-1:0] active_fingers;
  logic           [   NUM_FINGERS-1:0] started_r;
  logic           [   NUM_FINGERS-1:0] waited;
  logic           [   NUM_FINGERS-1:0] have_flags_r;
  logic           [   SYM_INDEX_W-1:0] flags_symbol_r   [NUM_FINGERS];
  logic           [   SYM_INDEX_W-1:0] symbol_change    [NUM_FINGERS];
  logic           [   NUM_FINGERS-1:0] own_frame_r;
  logic           [   NUM_FINGERS-1:0] own_frame;
  logic           [   NUM_FINGERS-1:0] counted;
  logic           [   NUM_FINGERS-1:0] at_last_chip;
  logic           [   SYM_INDEX_W-1:0] symbols_ahead    [NUM_FINGERS];
  logic           [  TAIL_CHIPS_W-1:0] main_past_r;
  logic           [   SYM_INDEX_W-1:0] end_symbol_r;
  logic           [   SYM_INDEX_W-1:0] last_symbol_r;
  logic           [          SF_W-1:0] last_chip_r;
  logic                                tail_clear;
  logic                                tail_passed;

  assign main_status = i_finger_status[i_main_finger];
  assign main_symbol = main_status.chip_valid && main_status.sym_start;
  assign burst_open  = (state_r == BURST_UW) || (state_r == BURST_DATA);
  assign start_now   = (state_r == BURST_IDLE) && i_dwell_event.handoff;

  // Compare the unique word while the burst waits for it
  always_comb begin
    hyp_gated = i_hyp;
    hyp_gated.valid = i_hyp.valid && (state_r == BURST_UW);
  end

  snf_burst_uw u_uw (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dqpsk     (i_cfg.dqpsk),
      .i_uw_len    (i_cfg.uw_len),
      .i_uw_max_err(i_cfg.uw_max_err),
      .i_uw_pattern(i_cfg.uw_pattern),
      .i_hyp       (hyp_gated),
      .o_valid     (uw_valid),
      .o_hyp       (uw_hyp),
      .o_sym_index (uw_sym_index),
      .o_match     (uw_match),
      .o_corr      (uw_corr),
      .o_errors    (uw_errors),
      .o_energy    (uw_energy)
  );

  // Choose the largest correlation over one symbol of every hypothesis from the first match
  assign symbol_hyps = (i_cfg.sf < SF_W'(NUM_HYPS)) ? COUNT_W'(i_cfg.sf) : COUNT_W'(NUM_HYPS);
  assign choice_window = symbol_hyps - COUNT_W'(1);
  assign window_match = uw_valid && uw_match && !extending_r;
  assign better = window_match && (!choosing_r || (uw_corr > best_corr_r));
  assign window_fewest = (window_match && (!choosing_r || uw_errors < fewest_r)) ? uw_errors :
      fewest_r;
  assign window_end = (state_r == BURST_UW) && uw_valid && !extending_r &&
      ((!choosing_r && uw_match && choice_window == '0) ||
       (choosing_r && remaining_r == COUNT_W'(1)));

  // Check a circular distance of NEAR_HYPS or less
  function automatic logic hyp_near(input logic [HYP_W-1:0] first, input logic [HYP_W-1:0] second,
                                    input logic [COUNT_W-1:0] wrap);
    logic [HYP_W-1:0] gap;
    gap = (first > second) ? first - second : second - first;
    return (gap <= HYP_W'(NEAR_HYPS)) || (COUNT_W'(gap) >= wrap);
  endfunction

  // Drop the window when its best match lies more than NEAR_HYPS hypotheses from the verdict of
  // most soft energy, which lies on the boundary, and that verdict misses the word. A hypothesis
  // near half a symbol off decides the symbols next to each phase change from noise and can match
  // the word symbols before its place. The distance is circular over the hypotheses in use, because
  // hypothesis 0 of one symbol follows the last hypothesis of the symbol before. The first of equal
  // energies is the peak.
  assign near_wrap = symbol_hyps - COUNT_W'(NEAR_HYPS);
  assign new_near_peak = hyp_near(uw_hyp, peak_hyp_r, near_wrap);
  assign best_near_new = hyp_near(best_hyp_r, uw_hyp, near_wrap);
  assign peak_above = !choosing_r || (uw_energy > peak_energy_r);
  assign peak_match = peak_above ? uw_match : peak_match_r;
  always_comb begin
    if (better && peak_above) best_near = 1'b1;
    else if (better) best_near = new_near_peak;
    else if (peak_above) best_near = best_near_new;
    else best_near = best_near_r;
  end
  assign reject = window_end && !best_near && !peak_match;

  // Compare the next symbol of every hypothesis when no match of the window is free of errors. A
  // burst of one data symbol skips this to keep the guard time.
  assign extend = window_end && !reject && extend_allowed_r && (window_fewest != '0);
  assign later_better = uw_valid && extending_r && uw_match && (uw_errors < fewest_r) &&
      (!later_valid_r || (uw_errors < later_errors_r) ||
       ((uw_errors == later_errors_r) && (uw_corr > later_corr_r)));
  assign later_end = (state_r == BURST_UW) && uw_valid && extending_r &&
      (remaining_r == COUNT_W'(1));
  assign found = (window_end && !reject && !extend) || later_end;
  assign take_later = later_better || (extending_r && later_valid_r);

  always_comb begin
    if (later_better) begin
      found_hyp    = uw_hyp;
      found_symbol = uw_sym_index;
      found_freq   = i_freq;
    end else if (take_later) begin
      found_hyp    = later_hyp_r;
      found_symbol = later_symbol_r;
      found_freq   = later_freq_r;
    end else if (better) begin
      found_hyp    = uw_hyp;
      found_symbol = uw_sym_index;
      found_freq   = i_freq;
    end else begin
      found_hyp    = best_hyp_r;
      found_symbol = best_symbol_r;
      found_freq   = best_freq_r;
    end
  end

  // Pass exactly data_symbols symbols
  assign data_take = (state_r == BURST_DATA) && i_data.valid && (data_count_r < i_cfg.data_symbols);
  assign data_last = data_take && (data_count_r == last_index_r);

  always_ff @(posedge i_clk) begin
    last_index_r     <= i_cfg.data_symbols - 1'b1;
    extend_allowed_r <= i_cfg.data_symbols > DATA_SYMBOLS_W'(1);
  end

  // Hold a complete burst until every finger has passed its last data chip. A decision from the
  // symbol unit's product buffer lies on the winning hypothesis, up to half a symbol before the
  // aligned boundary. A finger's flags count from its own first chip of the new frame, and the
  // main finger's also once the stamp has seen it in the new frame.
  always_ff @(posedge i_clk) begin
    end_symbol_r  <= SYM_INDEX_W'(i_cfg.data_symbols);
    last_symbol_r <= SYM_INDEX_W'(i_cfg.data_symbols) - SYM_INDEX_W'(1);
    last_chip_r   <= i_cfg.sf - SF_W'(1);
  end

  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      active_fingers[f] = i_finger_status[f].active;
      waited[f] = active_fingers[f] && i_finger_status[f].locked && started_r[f];
      symbols_ahead[f] = i_finger_status[f].sym_index - end_symbol_r;
      at_last_chip[f] = (i_finger_status[f].sym_index == last_symbol_r) &&
          (i_finger_status[f].chip_in_sym == last_chip_r);
      counted[f] = own_frame[f] || ((FINGER_W'(f) == i_main_finger) ? framed :
          (frame_age_r == FRAME_SETTLE_W'(FRAME_SETTLE)));
      past_end[f] = past_end_r[f] || (counted[f] && i_finger_status[f].chip_valid &&
                                      (!symbols_ahead[f][SYM_INDEX_W-1] || at_last_chip[f]));
    end
  end

  // Wait for another finger only while it is in lock and has delivered a chip since it became
  // active. A finger out of lock follows no path, and a finger that still waits for the start
  // index of its assignment has no chip of this burst to pass.
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      if (!i_rst_n || !active_fingers[f]) started_r[f] <= 1'b0;
      else if (i_finger_status[f].chip_valid) started_r[f] <= 1'b1;
    end
  end

  // Take a finger's first chip after uw_found whose symbol index neither stays nor steps by one
  // as the first of the new frame. A timing step moves the flags by one chip at most.
  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      symbol_change[f] = i_finger_status[f].sym_index - flags_symbol_r[f];
      own_frame[f] = own_frame_r[f] || (uw_found_r && have_flags_r[f] &&
                                        i_finger_status[f].chip_valid &&
                                        symbol_change[f] > SYM_INDEX_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      if (!i_rst_n || !active_fingers[f]) have_flags_r[f] <= 1'b0;
      else if (i_finger_status[f].chip_valid) have_flags_r[f] <= 1'b1;
      if (i_finger_status[f].chip_valid) flags_symbol_r[f] <= i_finger_status[f].sym_index;
      if (!i_rst_n || start_now || !active_fingers[f]) own_frame_r[f] <= 1'b0;
      else own_frame_r[f] <= own_frame[f];
    end
  end

  assign framed = framed_r || (uw_found_r && stamp_framed);
  assign tail_passed = past_end_r[i_main_finger] || (|(past_end_r & waited));
  assign tail_clear = (past_end[i_main_finger] || !active_fingers[i_main_finger]) &&
      ((&(past_end | ~waited)) || (main_past_r == TAIL_CHIPS_W'(TAIL_CHIPS)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_now) begin
      framed_r    <= 1'b0;
      frame_age_r <= '0;
      past_end_r  <= '0;
      main_past_r <= '0;
    end else begin
      if (framed || (state_r == BURST_HOLD && hold_r == '0)) framed_r <= 1'b1;
      if (framed_r && frame_age_r != FRAME_SETTLE_W'(FRAME_SETTLE))
        frame_age_r <= frame_age_r + FRAME_SETTLE_W'(1);
      past_end_r <= past_end;
      if (past_end_r[i_main_finger] && main_status.chip_valid &&
          main_past_r != TAIL_CHIPS_W'(TAIL_CHIPS))
        main_past_r <= main_past_r + TAIL_CHIPS_W'(1);
    end
  end

  // Truncation causes while the burst is open
  assign channel_lost = !(i_state inside {CH_HANDOFF, CH_TRACK, CH_REACQ});
  assign cut_abort = burst_open && (!i_ctrl.enable || channel_lost);
  assign cut_reacq = burst_open && !cut_abort && i_dwell_event.reacq_timeout;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= BURST_IDLE;
      end_kind_r     <= END_COMPLETE;
      next_seq_r     <= '0;
      seq_r          <= '0;
      symbol_count_r <= '0;
      choosing_r     <= 1'b0;
      extending_r    <= 1'b0;
      remaining_r    <= '0;
      best_hyp_r     <= '0;
      best_symbol_r  <= '0;
      best_corr_r    <= '0;
      best_freq_r    <= '0;
      fewest_r       <= '0;
      peak_energy_r  <= '0;
      peak_hyp_r     <= '0;
      peak_match_r   <= 1'b0;
      best_near_r    <= 1'b0;
      later_valid_r  <= 1'b0;
      later_hyp_r    <= '0;
      later_symbol_r <= '0;
      later_corr_r   <= '0;
      later_errors_r <= '0;
      later_freq_r   <= '0;
      freq_r         <= '0;
      uw_found_r     <= 1'b0;
      data_count_r   <= '0;
      erasures_r     <= '0;
      fingers_r      <= '0;
      settle_r       <= '0;
      hold_r         <= '0;
      end_main_r     <= '0;
      report_index_r <= '0;
      status_r       <= STATUS_COMPLETE;
      trunc_r        <= TRUNC_NONE;
      delivered_r    <= '0;
      timing_r       <= '0;
      event_r        <= '0;
      open_r         <= '0;
      soft_r         <= '0;
      report_r       <= '0;
      snr_clear_r    <= 1'b0;
      snr_start_r    <= 1'b0;
      stamp_clear_r  <= 1'b0;
      stamp_arm_r    <= 1'b0;
    end else begin
      timing_r          <= '0;
      event_r.start     <= 1'b0;
      event_r.uw_found  <= 1'b0;
      event_r.uw_miss   <= 1'b0;
      event_r.complete  <= 1'b0;
      event_r.truncated <= 1'b0;
      event_r.aborted   <= 1'b0;
      open_r            <= '0;
      soft_r            <= '0;
      report_r          <= '0;
      snr_clear_r       <= 1'b0;
      snr_start_r       <= 1'b0;
      stamp_clear_r     <= 1'b0;
      stamp_arm_r       <= 1'b0;

      if (main_symbol && burst_open && symbol_count_r != '1)
        symbol_count_r <= symbol_count_r + 1'b1;

      // Mark the burst as ending once a path finger has passed the last data chip
      if ((state_r == BURST_DATA || state_r == BURST_HOLD) && tail_passed) event_r.ending <= 1'b1;

      case (state_r)
        BURST_IDLE: begin
          if (start_now) begin
            seq_r                <= next_seq_r;
            next_seq_r           <= next_seq_r + 1'b1;
            open_r.valid         <= 1'b1;
            open_r.seq           <= next_seq_r;
            timing_r.burst_start <= 1'b1;
            event_r.start        <= 1'b1;
            event_r.in_burst     <= 1'b1;
            symbol_count_r       <= '0;
            choosing_r           <= 1'b0;
            extending_r          <= 1'b0;
            uw_found_r           <= 1'b0;
            data_count_r         <= '0;
            erasures_r           <= '0;
            fingers_r            <= '0;
            freq_r               <= '0;
            snr_clear_r          <= 1'b1;
            stamp_clear_r        <= 1'b1;
            state_r              <= BURST_UW;
          end
        end

        BURST_UW: begin
          // Track the best match of the window and its fewest errors
          if (better) begin
            best_hyp_r    <= uw_hyp;
            best_symbol_r <= uw_sym_index;
            best_corr_r   <= uw_corr;
            best_freq_r   <= i_freq;
          end
          fewest_r <= window_fewest;
          if (uw_valid && choosing_r) remaining_r <= remaining_r - 1'b1;
          if (uw_valid && uw_match && !choosing_r) begin
            choosing_r  <= 1'b1;
            remaining_r <= choice_window;
          end

          // Track the energy peak of the window and the best match's distance to it
          if (uw_valid && !extending_r && (choosing_r || uw_match)) begin
            if (peak_above) begin
              peak_energy_r <= uw_energy;
              peak_hyp_r    <= uw_hyp;
            end
            peak_match_r <= peak_match;
            best_near_r  <= best_near;
          end

          // Drop a far match beside a missed peak and search on
          if (reject) choosing_r <= 1'b0;

          // Track the best match of the next symbol
          if (later_better) begin
            later_valid_r  <= 1'b1;
            later_hyp_r    <= uw_hyp;
            later_symbol_r <= uw_sym_index;
            later_corr_r   <= uw_corr;
            later_errors_r <= uw_errors;
            later_freq_r   <= i_freq;
          end
          if (extend) begin
            extending_r   <= 1'b1;
            later_valid_r <= 1'b0;
            remaining_r   <= symbol_hyps;
          end

          if (cut_abort || cut_reacq) begin
            end_kind_r <= cut_abort ? END_ABORT : END_REACQ;
            settle_r   <= SETTLE_W'(SETTLE_MIN);
            snr_start_r <= 1'b1;
            state_r    <= BURST_SETTLE;
          end else if (found) begin
            timing_r.uw_found   <= 1'b1;
            timing_r.hyp        <= found_hyp;
            timing_r.data_start <= found_symbol + 1'b1;
            freq_r              <= found_freq;
            event_r.uw_found    <= 1'b1;
            uw_found_r          <= 1'b1;
            stamp_arm_r         <= 1'b1;
            state_r             <= BURST_DATA;
          end else if (!choosing_r && !(uw_valid && uw_match) &&
                       symbol_count_r >= i_cfg.uw_timeout) begin
            end_kind_r  <= END_UW_MISS;
            settle_r    <= SETTLE_W'(SETTLE_MIN);
            snr_start_r <= 1'b1;
            state_r     <= BURST_SETTLE;
          end
        end

        BURST_DATA: begin
          if (data_take) begin
            soft_r.valid <= 1'b1;
            soft_r.pair  <= i_cfg.dqpsk;
            soft_r.soft0 <= i_data.soft0;
            soft_r.soft1 <= i_cfg.dqpsk ? i_data.soft1 : '0;
            soft_r.last  <= data_last;
            data_count_r <= data_count_r + 1'b1;
            fingers_r    <= fingers_r | i_data.fingers;
            if (i_data.erasure && !i_out_status.overflow) erasures_r <= erasures_r + 1'b1;
          end
          if (cut_abort || cut_reacq) begin
            end_kind_r  <= cut_abort ? END_ABORT : END_REACQ;
            settle_r    <= SETTLE_W'(SETTLE_MIN);
            snr_start_r <= 1'b1;
            state_r     <= BURST_SETTLE;
          end else if (data_last || data_count_r >= i_cfg.data_symbols) begin
            end_kind_r  <= END_COMPLETE;
            hold_r      <= STAMP_WAIT_W'(STAMP_WAIT);
            settle_r    <= SETTLE_W'(HOLD_SETTLE);
            snr_start_r <= 1'b1;
            state_r     <= BURST_HOLD;
          end
        end

        BURST_HOLD: begin
          // Give the time stamp a bounded wait for the new symbol frame
          if (hold_r != '0) hold_r <= hold_r - 1'b1;
          if (settle_r != '0) settle_r <= settle_r - 1'b1;

          // End the burst once the output unit has counted the last symbol. The SNR, the time
          // stamp and the report finish after the end event, so that the search restarts without
          // them.
          if (settle_r == '0 && (!i_ctrl.enable || tail_clear)) begin
            timing_r.burst_end <= 1'b1;
            event_r.in_burst   <= 1'b0;
            event_r.ending     <= 1'b0;
            delivered_r        <= i_out_status.delivered;
            if (i_out_status.overflow) begin
              event_r.truncated <= 1'b1;
              status_r          <= STATUS_TRUNCATED;
              trunc_r           <= TRUNC_OVERFLOW;
            end else begin
              event_r.complete <= 1'b1;
              status_r         <= STATUS_COMPLETE;
              trunc_r          <= TRUNC_NONE;
            end
            hold_r     <= STAMP_WAIT_W'(REPORT_WAIT);
            end_main_r <= i_main_finger;
            state_r    <= BURST_FINISH;
          end
        end

        BURST_FINISH: begin
          // Let the time stamp finish its calculation for the report
          if (hold_r != '0) hold_r <= hold_r - 1'b1;
          if (snr_done && stamp_settled) begin
            report_index_r <= '0;
            state_r        <= BURST_REPORT;
          end
        end

        BURST_SETTLE: begin
          // Let the output unit count the last symbol and the SNR finish
          if (settle_r != '0) settle_r <= settle_r - 1'b1;
          if (settle_r == '0 && snr_done && !snr_start_r) begin
            timing_r.burst_end <= 1'b1;
            event_r.in_burst   <= 1'b0;
            event_r.ending     <= 1'b0;
            delivered_r        <= i_out_status.delivered;
            trunc_r            <= TRUNC_NONE;
            case (end_kind_r)
              END_UW_MISS: begin
                event_r.uw_miss <= 1'b1;
                status_r        <= STATUS_UW_MISS;
              end
              END_REACQ: begin
                event_r.truncated <= 1'b1;
                status_r          <= STATUS_TRUNCATED;
                trunc_r           <= TRUNC_REACQ;
              end
              default: begin
                event_r.aborted <= 1'b1;
                status_r        <= STATUS_TRUNCATED;
                trunc_r         <= TRUNC_ABORT;
              end
            endcase
            report_index_r <= '0;
            state_r        <= BURST_REPORT;
          end
        end

        BURST_REPORT: begin
          report_r.valid <= 1'b1;
          report_r.data  <= report_word;
          report_r.last  <= (report_index_r == REPORT_INDEX_W'(REPORT_WORDS - 1));
          report_index_r <= report_index_r + 1'b1;
          if (report_index_r == REPORT_INDEX_W'(REPORT_WORDS - 1)) state_r <= BURST_IDLE;
        end

        default: state_r <= BURST_IDLE;
      endcase
    end
  end

  // Report words
  always_comb begin
    report_word = '0;
    case (report_index_r)
      REPORT_INDEX_W'(0): begin
        report_word[31:0]  = seq_r;
        report_word[39:32] = status_r;
        report_word[47:40] = trunc_r;
        report_word[51:48] = fingers_r;
      end
      REPORT_INDEX_W'(1): begin
        report_word[31:0]  = 32'(delivered_r);
        report_word[63:32] = erasures_r;
      end
      REPORT_INDEX_W'(2): begin
        if (stamp_valid) report_word[STAMP_W-1:0] = stamp;
      end
      REPORT_INDEX_W'(3): begin
        if (uw_found_r) report_word[31:0] = freq_r;
        if (stamp_valid) begin
          report_word[55:32] = stamp_phase;
          report_word[61:56] = stamp_fine;
        end
      end
      REPORT_INDEX_W'(4): begin
        report_word[15:0] = snr;
      end
      default: begin
      end
    endcase
  end

  snf_burst_snr u_snr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (snr_clear_r),
      .i_valid      (data_take),
      .i_mag        (i_data.mag),
      .i_phase_error(i_data.phase_error),
      .i_start      (snr_start_r),
      .o_done       (snr_done),
      .o_snr        (snr)
  );

  // Keep the stamp fixed from the end decision to the last report word, except that the
  // calculation of a complete burst finishes after its end event
  assign stamp_settled = stamp_done || !stamp_framed || hold_r == '0;
  assign stamp_freeze = state_r inside {BURST_SETTLE, BURST_REPORT} ||
      (state_r == BURST_FINISH && stamp_settled);

  // Keep the main finger of the burst for the stamp after the end event. Channel control resets
  // the main finger when it releases the fingers, which would restart the period records.
  assign stamp_main = (state_r inside {BURST_FINISH, BURST_REPORT}) ? end_main_r : i_main_finger;

  snf_burst_stamp u_stamp (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (stamp_clear_r),
      .i_arm     (stamp_arm_r),
      .i_status  (i_finger_status[stamp_main]),
      .i_main    (stamp_main),
      .i_index   (i_index),
      .i_sf      (i_cfg.sf),
      .i_period  (i_cfg.code_period),
      .i_last    (last_index_r),
      .i_lock_max(i_cfg.lock_max),
      .i_gap     ((i_state == CH_REACQ) || i_stamp_hold),
      .i_freeze  (stamp_freeze),
      .o_framed  (stamp_framed),
      .o_valid   (stamp_valid),
      .o_done    (stamp_done),
      .o_stamp   (stamp),
      .o_fine    (stamp_fine),
      .o_phase   (stamp_phase)
  );

  assign o_timing_cmd = timing_r;
  assign o_event      = event_r;
  assign o_open       = open_r;
  assign o_soft       = soft_r;
  assign o_report     = report_r;
  assign o_seq        = seq_r;

`ifndef SYNTHESIS
  // Count open bursts against their end events
  logic       open_burst_r;
  logic       end_pulse;
  logic [3:0] end_pulses;

  assign end_pulses = {o_event.uw_miss, o_event.complete, o_event.truncated, o_event.aborted};
  assign end_pulse  = |end_pulses;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_burst_r <= 1'b0;
    end else if (o_event.start) begin
      open_burst_r <= 1'b1;
    end else if (end_pulse) begin
      open_burst_r <= 1'b0;
    end
  end

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {BURST_IDLE, BURST_UW, BURST_DATA, BURST_HOLD, BURST_SETTLE, BURST_FINISH,
                      BURST_REPORT})
  else $error("snf_burst: illegal state");

  a_start_when_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event.start |-> !open_burst_r)
  else $error("snf_burst: burst start while a burst is open");

  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_pulse |-> open_burst_r && $onehot(
      end_pulses
  ))
  else $error("snf_burst: end event without an open burst or more than one end event");

  a_handoff_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dwell_event.handoff |-> state_r == BURST_IDLE)
  else $error("snf_burst: hand-off before the last report word of the previous burst");

  a_report_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report.valid && !o_report.last |=> o_report.valid)
  else $error("snf_burst: report words not contiguous");

  a_report_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_pulse |-> ##[1:REPORT_DELAY] o_report.valid)
  else $error("snf_burst: no report within %0d cycles of the end event", REPORT_DELAY);

  a_data_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == BURST_DATA |-> data_count_r <= i_cfg.data_symbols)
  else $error("snf_burst: %0d data symbols passed, limit %0d", data_count_r, i_cfg.data_symbols);

  a_last_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_soft.valid && o_soft.last |-> data_count_r == i_cfg.data_symbols)
  else $error("snf_burst: last flag on data symbol %0d of %0d", data_count_r, i_cfg.data_symbols);

  a_data_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_take |-> i_data.sym_index == data_count_r)
  else $error("snf_burst: data symbol %0d arrived as number %0d", i_data.sym_index, data_count_r);
`endif

endmodule
