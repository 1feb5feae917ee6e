// Time stamp and code phase of data symbol 0

module snf_burst_stamp
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Burst control
    input logic i_clear,
    input logic i_arm,

    // Main finger
    /* verilator lint_off UNUSEDSIGNAL */
    input finger_status_t                i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [FINGER_W-1:0] i_main,

    // Input sample count
    input logic [INDEX_W-1:0] i_index,

    // Configuration
    input logic [          SF_W-1:0] i_sf,
    input logic [  CODE_PHASE_W-1:0] i_period,
    input logic [DATA_SYMBOLS_W-1:0] i_last,
    input logic [               7:0] i_lock_max,

    // Reacquisition gap, and the result kept for the report
    input logic i_gap,
    input logic i_freeze,

    // Result of the latest finished calculation, held until the next clear
    output logic                    o_framed,
    output logic                    o_valid,
    output logic                    o_done,
    output logic [     STAMP_W-1:0] o_stamp,
    output logic [      FINE_W-1:0] o_fine,
    output logic [CODE_PHASE_W-1:0] o_phase
);

  localparam int TIME_W = INDEX_W + FINE_W;
  localparam int HALF_W = TIME_W / 2;
  localparam int SPAN_W = 32;
  localparam int COUNT_W = 24;
  localparam int EXP_W = 5;
  localparam int FIRST_EXP = 6;
  localparam int LAST_EXP = 23;
  localparam int DELTA_EXP = 16;
  localparam int DELTA_W = 24;
  localparam int SCALED_W = SPAN_W + DELTA_EXP - FIRST_EXP;
  localparam logic [DELTA_W-1:0] NOMINAL_DELTA = DELTA_W'(128 << DELTA_EXP);
  localparam int SYMBOLS_W = SYM_INDEX_W - 1;
  localparam int Q_W = 24;
  localparam int REDUCE_STEPS = Q_W;
  localparam int SHIFT_W = Q_W + REDUCE_STEPS;
  localparam int STAMP_OFFSET = 64 * RRC_DELAY - 32;
  localparam int STEP_W = 5;
  localparam int LOG_W = 5;
  localparam int WRAPS_W = STAMP_W - INDEX_W;
  localparam int TOP_W = 2;
  localparam int STEPS_W = 8;
  localparam int PRODUCT_W = Q_W + DELTA_W;

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_CHIPS,
    STATE_LOAD,
    STATE_MULTIPLY,
    STATE_TIME_LOW,
    STATE_TIME_HIGH,
    STATE_BACK_LOW,
    STATE_BACK_HIGH,
    STATE_STAMP_LOW,
    STATE_STAMP_HIGH,
    STATE_PHASE,
    STATE_WRAP
  } state_e;

  state_e                   state_r;

  // Follow the main finger's chips
  logic                     have_previous_r;
  logic   [SYM_INDEX_W-1:0] previous_symbol_r;
  logic   [SYM_INDEX_W-1:0] previous_symbol_next_r;
  logic   [       SF_W-1:0] previous_chip_next_r;
  logic                     previous_wraps_r;
  logic   [       SF_W-1:0] previous_chip_r;
  logic   [       SF_W-1:0] previous_chip_skip_r;
  logic                     previous_near_r;
  logic   [       SF_W-1:0] last_chip_r;
  logic   [       SF_W-1:0] near_chip_r;
  logic   [   FINGER_W-1:0] main_r;
  logic                     continuous;
  logic                     main_changed;

  assign main_changed = (i_main != main_r);
  // Successor of the previous chip, prepared when that chip arrived
  assign continuous = have_previous_r && (previous_wraps_r ?
      (i_status.sym_index == previous_symbol_next_r && i_status.chip_in_sym == '0) :
      (i_status.sym_index == previous_symbol_r && i_status.chip_in_sym == previous_chip_next_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_previous_r <= 1'b0;
      main_r          <= '0;
    end else begin
      main_r <= i_main;
      if (main_changed || i_clear) begin
        have_previous_r <= 1'b0;
      end else if (i_status.chip_valid) begin
        have_previous_r <= 1'b1;
      end
    end
    last_chip_r <= i_sf - 1'b1;
    near_chip_r <= i_sf - SF_W'(2);
    if (i_status.chip_valid) begin
      previous_symbol_r      <= i_status.sym_index;
      previous_symbol_next_r <= i_status.sym_index + 1'b1;
      previous_chip_next_r   <= i_status.chip_in_sym + 1'b1;
      previous_wraps_r       <= (i_status.chip_in_sym == last_chip_r);
      previous_chip_r        <= i_status.chip_in_sym;
      previous_chip_skip_r   <= i_status.chip_in_sym + SF_W'(2);
      previous_near_r        <= (i_status.chip_in_sym == near_chip_r);
    end
  end

  // A timing step or a one-chip move repeats the previous chip's flags (one chip later) or
  // skips one position (one chip earlier)
  logic repeat_step;
  logic skip_step;

  assign repeat_step = have_previous_r && i_status.sym_index == previous_symbol_r &&
      i_status.chip_in_sym == previous_chip_r;
  always_comb begin
    if (previous_wraps_r)
      skip_step = i_status.sym_index == previous_symbol_next_r && i_status.chip_in_sym == SF_W'(1);
    else if (previous_near_r)
      skip_step = i_status.sym_index == previous_symbol_next_r && i_status.chip_in_sym == '0;
    else
      skip_step = i_status.sym_index == previous_symbol_r &&
          i_status.chip_in_sym == previous_chip_skip_r;
    skip_step = skip_step && have_previous_r;
  end

  // Measure the chip period from the burst start over a baseline doubling from 64 chips
  logic                counting_r;
  logic                gap_seen_r;
  logic                marks_done_r;
  logic [ COUNT_W-1:0] chips_seen_r;
  logic [ COUNT_W-1:0] next_mark_r;
  logic [   EXP_W-1:0] mark_exp_r;
  logic [   EXP_W-1:0] span_exp_r;
  logic [  SPAN_W-1:0] chip_time;
  logic [  SPAN_W-1:0] first_time_r;
  logic [  SPAN_W-1:0] mark_time_r;
  logic                mark_r;
  logic [  SPAN_W-1:0] span_r;
  logic                span_ready_r;
  logic [SCALED_W-1:0] scaled;
  logic [ DELTA_W-1:0] delta_r;
  logic                chip_counted;
  logic                at_mark;

  assign chip_time = {i_status.chip_index[SPAN_W-FINE_W-1:0], 6'd0} - SPAN_W'({i_status.fine, 1'b0});
  assign chip_counted = counting_r && i_status.chip_valid && !marks_done_r && !gap_seen_r;
  assign at_mark = chips_seen_r == next_mark_r;

  // Start at the hand-off, so that the baseline spans the preamble and the unique word. A
  // frame set late puts data symbol 0 a symbol or more before the first chip taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) counting_r <= 1'b0;
    else if (i_clear) counting_r <= 1'b1;
  end

  // Stop the records at a reacquisition gap, across which the finger's timing can move
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || main_changed) gap_seen_r <= 1'b0;
    else if (i_gap && counting_r) gap_seen_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || main_changed) begin
      marks_done_r <= 1'b0;
      chips_seen_r <= '0;
      next_mark_r  <= COUNT_W'(1 << FIRST_EXP);
      mark_exp_r   <= EXP_W'(FIRST_EXP);
      mark_r       <= 1'b0;
      span_ready_r <= 1'b0;
      delta_r      <= NOMINAL_DELTA;
    end else begin
      mark_r       <= chip_counted && at_mark;
      span_ready_r <= mark_r;
      if (chip_counted) begin
        chips_seen_r <= chips_seen_r + 1'b1;
        if (at_mark) begin
          next_mark_r  <= next_mark_r << 1;
          mark_exp_r   <= mark_exp_r + 1'b1;
          span_exp_r   <= mark_exp_r;
          marks_done_r <= mark_exp_r == EXP_W'(LAST_EXP);
        end
      end
      if (span_ready_r) begin
        delta_r <= (scaled[SCALED_W-1:DELTA_W] != '0) ? '1 : scaled[DELTA_W-1:0];
      end
    end
    if (chip_counted && chips_seen_r == '0) first_time_r <= chip_time;
    if (chip_counted && at_mark) mark_time_r <= chip_time;
    if (mark_r) span_r <= mark_time_r - first_time_r;
  end

  // Scale the span of 2^e chips to 2^16 chips
  assign scaled = {span_r, (DELTA_EXP - FIRST_EXP)'(0)} >> (span_exp_r - EXP_W'(FIRST_EXP));

  // Largest symbol index whose chips stay within the Q_W bits of the calculation
  logic [    LOG_W-1:0] sf_log2;
  logic [SYMBOLS_W-1:0] symbol_limit_r;

  always_comb begin
    sf_log2 = '0;
    for (int b = 0; b < SF_W; b++) begin
      if (i_sf[b]) sf_log2 = LOG_W'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (sf_log2 <= LOG_W'(Q_W - 1 - SYMBOLS_W)) symbol_limit_r <= '1;
    else symbol_limit_r <= SYMBOLS_W'((1 << (Q_W - 1)) >> sf_log2) - 1'b1;
  end

  // Count the wraps of the input sample count
  logic [        1:0] index_top_r;
  logic [WRAPS_W-1:0] wraps_r;
  logic [WRAPS_W-1:0] chip_wraps;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_top_r <= '0;
      wraps_r     <= '0;
    end else begin
      index_top_r <= i_index[INDEX_W-1-:2];
      if (index_top_r[1] && !i_index[INDEX_W-1]) wraps_r <= wraps_r + 1'b1;
    end
  end

  // Give a chip the wrap count of its own index. A chip lies far less than a quarter of the
  // count from the input, so the top two bits tell on which side of a wrap it lies.
  always_comb begin
    chip_wraps = wraps_r;
    if (i_status.chip_index[INDEX_W-1-:2] == 2'b11 && index_top_r == 2'b00)
      chip_wraps = wraps_r - 1'b1;
    else if (i_status.chip_index[INDEX_W-1-:2] == 2'b00 && index_top_r == 2'b11)
      chip_wraps = wraps_r + 1'b1;
  end

  // Take the first chip of the new frame after the arm, then every data symbol start up to the
  // last and every break of the frame before it, so the latest one holds the frame as tracked
  logic                 armed_r;
  logic                 seen_r;
  logic                 final_seen_r;
  logic                 new_frame;
  logic                 in_range;
  logic                 take;
  logic                 take_final;
  logic                 take_base;
  logic                 held_final_r;
  logic [SYMBOLS_W-1:0] held_symbols_r;
  logic [     SF_W-1:0] held_chips_r;
  logic [        Q_W:0] held_count_r;
  logic [  STEPS_W-1:0] held_steps_r;

  assign new_frame = i_status.chip_valid && !continuous && have_previous_r && !main_changed;
  assign in_range = !i_status.sym_index[SYM_INDEX_W-1] &&
      (i_status.sym_index[SYMBOLS_W-1:0] <= symbol_limit_r);
  assign take = armed_r && !i_freeze && i_status.chip_valid && in_range &&
      ((!seen_r && new_frame) ||
       (seen_r && !i_gap && (i_status.sym_start || (new_frame && !final_seen_r)) &&
        DATA_SYMBOLS_W'(i_status.sym_index) <= i_last));
  assign take_final = take && i_status.sym_start && DATA_SYMBOLS_W'(i_status.sym_index) == i_last;

  // The first chip taken on the main finger is the base of every calculation. The timing of a
  // later chip is not used, because a path that moves in a reacquisition gap would move the
  // stamp with it. A later chip gives the frame only, as its chip count from data symbol 0 less
  // the chips the finger delivered since the base, which differs from the base's own count by
  // the steps and moves of the frame.
  logic                    base_valid_r;
  logic [     INDEX_W-1:0] base_index_r;
  logic [     WRAPS_W-1:0] base_wraps_r;
  logic [      FINE_W-1:0] base_fine_r;
  logic [CODE_PHASE_W-1:0] base_phase_r;
  logic [           Q_W:0] chip_count_r;
  logic [     STEPS_W-1:0] steps_r;
  logic [     STEPS_W-1:0] steps_now;

  assign take_base = take && (!base_valid_r || main_changed);

  // Count the one-chip steps of the frame since the base
  always_comb begin
    steps_now = steps_r;
    if (take && new_frame && skip_step) steps_now = steps_r + 1'b1;
    else if (take && new_frame && repeat_step) steps_now = steps_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) base_valid_r <= 1'b0;
    else if (take) base_valid_r <= 1'b1;
    else if (main_changed) base_valid_r <= 1'b0;
    if (take_base) begin
      base_index_r <= i_status.chip_index;
      base_wraps_r <= chip_wraps;
      base_fine_r  <= i_status.fine;
      base_phase_r <= i_status.code_phase;
    end
    if (take_base) chip_count_r <= '0;
    else if (i_status.chip_valid) chip_count_r <= chip_count_r + 1'b1;
    if (take_base) steps_r <= '0;
    else steps_r <= steps_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      armed_r      <= 1'b0;
      seen_r       <= 1'b0;
      final_seen_r <= 1'b0;
    end else begin
      if (i_arm) armed_r <= 1'b1;
      if (armed_r && new_frame) seen_r <= 1'b1;
      if (take_final) final_seen_r <= 1'b1;
    end
  end

  // Form the frame of a chip taken. Only a start on chip 0 can follow the frame of the latest
  // result.
  logic                 take_final_zero;
  logic [SYMBOLS_W-1:0] take_symbols;
  logic [        Q_W:0] take_count;
  logic [  STEPS_W-1:0] take_steps;

  assign take_final_zero = take_final && i_status.chip_in_sym == '0;
  assign take_symbols = i_status.sym_index[SYMBOLS_W-1:0];
  assign take_count = take_base ? '0 : chip_count_r + 1'b1;
  assign take_steps = take_base ? '0 : steps_now;

  // Keep the latest frame taken while the main finger holds its path, as channel control
  // defines it. The symbol timing can step on noise while the lock count falls after a fade,
  // before the channel enters REACQ, so the gap returns to that frame and takes no chip.
  logic                 holds_path;
  logic                 gap_r;
  logic                 revert;
  logic                 saved_valid_r;
  logic                 saved_final_r;
  logic [SYMBOLS_W-1:0] saved_symbols_r;
  logic [     SF_W-1:0] saved_chips_r;
  logic [        Q_W:0] saved_count_r;
  logic [  STEPS_W-1:0] saved_steps_r;

  assign holds_path = i_status.active && i_status.locked && i_status.lock_count >= i_lock_max;
  assign revert = i_gap && !gap_r && saved_valid_r && !i_freeze;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gap_r <= 1'b0;
    else gap_r <= i_gap;
    if (!i_rst_n || i_clear) saved_valid_r <= 1'b0;
    else if (take) saved_valid_r <= holds_path || (saved_valid_r && !take_base);
    if (take && holds_path) begin
      saved_final_r   <= take_final_zero;
      saved_symbols_r <= take_symbols;
      saved_chips_r   <= i_status.chip_in_sym;
      saved_count_r   <= take_count;
      saved_steps_r   <= take_steps;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      held_final_r   <= take_final_zero;
      held_symbols_r <= take_symbols;
      held_chips_r   <= i_status.chip_in_sym;
      held_count_r   <= take_count;
      held_steps_r   <= take_steps;
    end else if (revert) begin
      held_final_r   <= saved_final_r;
      held_symbols_r <= saved_symbols_r;
      held_chips_r   <= saved_chips_r;
      held_count_r   <= saved_count_r;
      held_steps_r   <= saved_steps_r;
    end
  end

  // Arithmetic back to data symbol 0
  logic                    negative_r;
  logic [   SYMBOLS_W-1:0] symbols_r;
  logic [           Q_W:0] chips_r;
  logic [         Q_W-1:0] sf_shift_r;
  logic [         Q_W-1:0] multiplier_r;
  logic [     DELTA_W-1:0] delta_used_r;
  logic [     DELTA_W-1:0] product_high_r;
  logic [         Q_W-1:0] product_low_r;
  logic [      STEP_W-1:0] step_r;
  logic                    grow_r;
  logic                    shrink_r;
  logic                    fix_carry_r;
  logic [     STEPS_W-1:0] job_steps_r;
  logic                    job_gap_r;
  logic [CODE_PHASE_W-1:0] period_last_r;
  logic [      HALF_W-1:0] time_low_r;
  logic                    time_borrow_r;
  logic [      HALF_W-1:0] time_high_r;
  logic [       TOP_W-1:0] time_top_r;
  logic [      HALF_W-1:0] back_low_r;
  logic                    back_carry_r;
  logic [      HALF_W-1:0] back_high_r;
  logic [       TOP_W-1:0] back_top_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      HALF_W-1:0] stamp_low_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    stamp_borrow_r;
  logic [     INDEX_W-1:0] stamp_work_r;
  logic [       TOP_W-1:0] stamp_top_r;
  logic [     WRAPS_W-1:0] wraps_work_r;
  logic [      FINE_W-1:0] fine_work_r;
  logic [         Q_W-1:0] remainder_r;
  logic [     SHIFT_W-1:0] period_shift_r;
  logic [  CODE_PHASE_W:0] phase_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ Q_W+DELTA_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       DELTA_W:0] product_sum;
  logic [         Q_W-1:0] distance;
  logic [      SPAN_W-1:0] back_time;

  assign product = {product_high_r, product_low_r};
  assign back_time = product[Q_W+DELTA_W-1:DELTA_EXP];
  assign product_sum = {1'b0, product_high_r} + (multiplier_r[0] ? {1'b0, delta_used_r} : '0);
  // The frame can put data symbol 0 a few chips after the base
  assign distance = chips_r[Q_W] ? Q_W'(-chips_r) : chips_r[Q_W-1:0];

  // Products of the latest full calculation, which hold for the last data symbol start when the
  // frame has changed since that calculation started by one-chip steps alone, of which at most
  // one, so that the stamp is ready a few cycles after the start and the burst end is not held.
  // The one step is added to the products on the way. A new chip period makes the unit compute
  // the latest chip again, which renews them.
  logic                 full_r;
  logic                 prepared_r;
  logic                 prepared_stale_r;
  logic                 changed_r;
  logic                 change;
  logic                 prepared_negative_r;
  logic                 prepared_zero_r;
  logic [PRODUCT_W-1:0] prepared_product_r;
  logic [  DELTA_W-1:0] prepared_delta_r;
  logic [      Q_W-1:0] prepared_remainder_r;
  logic [  STEPS_W-1:0] prepared_steps_r;
  logic [  STEPS_W-1:0] shift;
  logic                 shift_up;
  logic                 shift_down;

  // A break in the gap is not taken, so its steps are not counted either
  assign change = (take && (take_base || (new_frame && !skip_step && !repeat_step))) ||
      (armed_r && seen_r && i_gap && new_frame) || revert;
  assign shift = held_steps_r - prepared_steps_r;
  assign shift_up = shift == STEPS_W'(1);
  assign shift_down = shift == '1;

  // Job choice: the last data symbol start with a fresh preparation first, then any chip taken
  logic pending_r;
  logic job_fast;
  logic job_full;

  assign job_fast = (state_r == STATE_IDLE) && pending_r && held_final_r && prepared_r &&
      !prepared_stale_r && (shift == '0 || shift_up || shift_down);
  assign job_full = (state_r == STATE_IDLE) && !job_fast && pending_r;

  // Compute a chip other than the last data symbol start again with every new
  // period record. Such a chip can be the only one taken, for example the
  // first of a frame set late in the last data symbol, and it may have been
  // computed before the first record at 2 samples per chip.
  logic taken_r;
  logic again;

  assign again = span_ready_r && taken_r && !held_final_r && !i_freeze;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      taken_r   <= 1'b0;
      pending_r <= 1'b0;
    end else begin
      if (take) taken_r <= 1'b1;
      if (take || again || revert) pending_r <= 1'b1;
      else if (job_fast || job_full) pending_r <= 1'b0;
    end
  end

  // Results, written when a calculation finishes
  logic                    valid_r;
  logic                    done_r;
  logic [     STAMP_W-1:0] stamp_r;
  logic [      FINE_W-1:0] fine_r;
  logic [CODE_PHASE_W-1:0] phase_out_r;
  logic [      FINE_W-1:0] round_part;
  logic [  CODE_PHASE_W:0] phase_over;
  logic [CODE_PHASE_W-1:0] phase_under;
  logic [CODE_PHASE_W-1:0] phase_wrapped;

  // Measure the fine timing from the rounded stamp, so that a stamp rounded
  // down gives a negative value. Times run in 1/64 sample, and the field is
  // in 1/64 chip.
  assign round_part  = {~back_low_r[FINE_W-1], back_low_r[FINE_W-2:0]};

  // Bring the code phase back into 0 to P - 1 from either side
  assign phase_over  = phase_r - (CODE_PHASE_W + 1)'(i_period);
  assign phase_under = phase_r[CODE_PHASE_W-1:0] + i_period;
  always_comb begin
    if (negative_r) begin
      phase_wrapped = phase_over[CODE_PHASE_W] ? phase_r[CODE_PHASE_W-1:0] :
          phase_over[CODE_PHASE_W-1:0];
    end else begin
      phase_wrapped = phase_r[CODE_PHASE_W] ? phase_under : phase_r[CODE_PHASE_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r          <= STATE_IDLE;
      valid_r          <= 1'b0;
      done_r           <= 1'b0;
      full_r           <= 1'b0;
      prepared_r       <= 1'b0;
      prepared_stale_r <= 1'b0;
      changed_r        <= 1'b0;
    end else begin
      if (change) begin
        prepared_stale_r <= 1'b1;
        changed_r        <= 1'b1;
      end
      if (take || again || revert) done_r <= 1'b0;

      // The last data symbol start drops any other job
      if (take_final) begin
        state_r <= STATE_IDLE;
      end else begin
        case (state_r)
          STATE_IDLE: begin
            step_r <= '0;
            full_r <= job_full;
            if (job_fast) begin
              state_r <= STATE_TIME_LOW;
            end else if (job_full) begin
              if (!change) changed_r <= 1'b0;
              job_steps_r <= held_steps_r;
              job_gap_r <= i_gap;
              state_r <= STATE_CHIPS;
            end
          end

          STATE_CHIPS: begin
            step_r <= step_r + 1'b1;
            // Stop once the symbol bits left are zero
            if (step_r == STEP_W'(SYMBOLS_W - 1) || symbols_r[SYMBOLS_W-1:1] == '0)
              state_r <= STATE_LOAD;
          end

          STATE_LOAD: begin
            step_r  <= '0;
            state_r <= STATE_MULTIPLY;
          end

          STATE_MULTIPLY: begin
            step_r <= step_r + 1'b1;
            if (step_r == STEP_W'(Q_W - 1)) state_r <= STATE_TIME_LOW;
          end

          STATE_TIME_LOW: begin
            if (full_r) begin
              prepared_r <= 1'b1;
              // Steps in a gap are not counted, so no job started in one prepares
              if (!change) prepared_stale_r <= changed_r || job_gap_r;
            end
            state_r <= STATE_TIME_HIGH;
          end

          STATE_TIME_HIGH:  state_r <= STATE_BACK_LOW;
          STATE_BACK_LOW:   state_r <= STATE_BACK_HIGH;
          STATE_BACK_HIGH:  state_r <= STATE_STAMP_LOW;
          STATE_STAMP_LOW:  state_r <= STATE_STAMP_HIGH;
          STATE_STAMP_HIGH: state_r <= STATE_PHASE;
          STATE_PHASE:      state_r <= STATE_WRAP;

          STATE_WRAP: begin
            if (!i_freeze) begin
              valid_r <= 1'b1;
              done_r  <= !pending_r && !take && !again && !revert;
            end
            state_r <= STATE_IDLE;
          end

          default: state_r <= STATE_IDLE;
        endcase
      end
    end
  end

  // Datapath of the calculation steps
  always_ff @(posedge i_clk) begin
    case (state_r)
      STATE_IDLE: begin
        symbols_r      <= held_symbols_r;
        chips_r        <= (Q_W + 1)'(held_chips_r) - held_count_r;
        sf_shift_r     <= Q_W'(i_sf);
        // The fast job starts from the prepared products, one chip further or nearer
        product_high_r <= prepared_product_r[PRODUCT_W-1:Q_W];
        product_low_r  <= prepared_product_r[Q_W-1:0];
        delta_used_r   <= prepared_delta_r;
        remainder_r    <= prepared_remainder_r;
        if (prepared_zero_r) begin
          negative_r <= shift_down;
          grow_r     <= shift_up || shift_down;
          shrink_r   <= 1'b0;
        end else begin
          negative_r <= prepared_negative_r;
          grow_r     <= prepared_negative_r ? shift_down : shift_up;
          shrink_r   <= prepared_negative_r ? shift_up : shift_down;
        end
      end
      STATE_CHIPS: begin
        // q = m * SF + c - n by shift and add over the symbol bits
        if (symbols_r[0]) chips_r <= chips_r + (Q_W + 1)'(sf_shift_r);
        symbols_r  <= symbols_r >> 1;
        sf_shift_r <= sf_shift_r << 1;
      end
      STATE_LOAD: begin
        negative_r     <= chips_r[Q_W];
        multiplier_r   <= distance;
        delta_used_r   <= delta_r;
        product_high_r <= '0;
        product_low_r  <= '0;
        remainder_r    <= distance;
        period_shift_r <= SHIFT_W'({i_period, (REDUCE_STEPS - 1)'(0)});
      end
      STATE_MULTIPLY: begin
        // |q| * delta with the product's low bits retiring one per step
        product_high_r <= product_sum[DELTA_W:1];
        product_low_r  <= {product_sum[0], product_low_r[Q_W-1:1]};
        multiplier_r   <= multiplier_r >> 1;

        // |q| mod P by shift and subtract, beside the multiplication
        if (period_shift_r[SHIFT_W-1:Q_W] == '0 && remainder_r >= period_shift_r[Q_W-1:0]) begin
          remainder_r <= remainder_r - period_shift_r[Q_W-1:0];
        end
        period_shift_r <= period_shift_r >> 1;
      end
      STATE_TIME_LOW: begin
        {time_borrow_r, time_low_r} <= {1'b0, base_index_r[HALF_W-FINE_W-1:0], 6'd0} -
            (HALF_W + 1)'({base_fine_r, 1'b0});
        if (!full_r && grow_r) begin
          {fix_carry_r, product_low_r} <= {1'b0, product_low_r} + (Q_W + 1)'(delta_used_r);
          remainder_r <= (remainder_r == Q_W'(period_last_r)) ? '0 : remainder_r + 1'b1;
        end else if (!full_r && shrink_r) begin
          {fix_carry_r, product_low_r} <= {1'b0, product_low_r} - (Q_W + 1)'(delta_used_r);
          remainder_r <= (remainder_r == '0) ? Q_W'(period_last_r) : remainder_r - 1'b1;
        end else begin
          fix_carry_r <= 1'b0;
        end
      end
      STATE_TIME_HIGH: begin
        if (!full_r && grow_r) product_high_r <= product_high_r + DELTA_W'(fix_carry_r);
        else if (!full_r && shrink_r) product_high_r <= product_high_r - DELTA_W'(fix_carry_r);
        // The top bits count the wraps of the count that the arithmetic crosses
        {time_top_r, time_high_r} <= {TOP_W'(0), base_index_r[INDEX_W-1:HALF_W-FINE_W]} -
            (HALF_W + TOP_W)'(time_borrow_r);
      end
      STATE_BACK_LOW: begin
        if (negative_r) begin
          {back_carry_r, back_low_r} <= {1'b0, time_low_r} + {1'b0, back_time[HALF_W-1:0]};
        end else begin
          {back_carry_r, back_low_r} <= {1'b0, time_low_r} - {1'b0, back_time[HALF_W-1:0]};
        end
      end
      STATE_BACK_HIGH: begin
        if (negative_r) begin
          {back_top_r, back_high_r} <= {time_top_r, time_high_r} +
              (HALF_W + TOP_W)'(back_time >> HALF_W) + (HALF_W + TOP_W)'(back_carry_r);
        end else begin
          {back_top_r, back_high_r} <= {time_top_r, time_high_r} -
              (HALF_W + TOP_W)'(back_time >> HALF_W) - (HALF_W + TOP_W)'(back_carry_r);
        end
      end
      STATE_STAMP_LOW: begin
        {stamp_borrow_r, stamp_low_r} <= {1'b0, back_low_r} - (HALF_W + 1)'(STAMP_OFFSET);
        fine_work_r <= FINE_W'($signed((FINE_W + 1)'(33) - (FINE_W + 1)'(round_part)) >>> 1);
      end
      STATE_STAMP_HIGH: begin
        {stamp_top_r, stamp_work_r} <= {
          {back_top_r, back_high_r} - (HALF_W + TOP_W)'(stamp_borrow_r),
          stamp_low_r[HALF_W-1:FINE_W]
        };
      end
      STATE_PHASE: begin
        if (negative_r) phase_r <= {1'b0, base_phase_r} + (CODE_PHASE_W + 1)'(remainder_r);
        else phase_r <= {1'b0, base_phase_r} - (CODE_PHASE_W + 1)'(remainder_r);
        wraps_work_r <= base_wraps_r + WRAPS_W'($signed(stamp_top_r));
      end
      STATE_WRAP: begin
        if (!i_freeze) begin
          stamp_r     <= {wraps_work_r, stamp_work_r};
          fine_r      <= fine_work_r;
          phase_out_r <= phase_wrapped;
        end
      end
      default: begin
      end
    endcase
  end

  // Keep the products of a full calculation for the last data symbol start
  always_ff @(posedge i_clk) begin
    period_last_r <= i_period - 1'b1;
    if (state_r == STATE_TIME_LOW && full_r && !take_final) begin
      prepared_negative_r  <= negative_r;
      prepared_zero_r      <= product == '0;
      prepared_product_r   <= product;
      prepared_delta_r     <= delta_used_r;
      prepared_remainder_r <= remainder_r;
      prepared_steps_r     <= job_steps_r;
    end
  end

  assign o_framed = seen_r;
  assign o_valid  = valid_r;
  assign o_done   = done_r;
  assign o_stamp  = stamp_r;
  assign o_fine   = fine_r;
  assign o_phase  = phase_out_r;

`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r inside {STATE_IDLE, STATE_CHIPS,
      STATE_LOAD, STATE_MULTIPLY, STATE_TIME_LOW, STATE_TIME_HIGH, STATE_BACK_LOW, STATE_BACK_HIGH,
      STATE_STAMP_LOW, STATE_STAMP_HIGH, STATE_PHASE, STATE_WRAP})
  else $error("snf_burst_stamp: illegal state");

  a_span_exponent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      span_ready_r |-> span_exp_r >= EXP_W'(FIRST_EXP) && span_exp_r <= EXP_W'(LAST_EXP))
  else $error("snf_burst_stamp: baseline exponent %0d", span_exp_r);

  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_stamp, o_fine, o_phase}
  ))
  else $error("snf_burst_stamp: unknown result");
`endif

endmodule
