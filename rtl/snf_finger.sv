// Rake finger

module snf_finger
  import snf_pkg::*;
#(
    parameter int INDEX = 0
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    // Only the finger fields are read, and the nudge acts in the interpolator
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t           i_cfg,
    input  ctrl_t          i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  chip_taps_t     i_taps,
    input  code_chip_t     i_code,
    input  finger_cmd_t    i_cmd,
    input  logic           i_symbol_locked,
    output nco_ctrl_t      o_nco,
    output wiped_chip_t    o_wiped,
    output prompt_dump_t   o_dump,
    output finger_status_t o_status
);

  localparam int TAPS = 3;
  localparam int TAP_EARLY = 0;
  localparam int TAP_PROMPT = 1;
  localparam int TAP_LATE = 2;
  localparam int COUNT_W = SF_W;

  // A dump is closed at this many chips whatever the mode, so the
  // accumulators cannot overflow when a symbol-phase step lengthens a symbol.
  localparam logic [COUNT_W-1:0] MAX_DUMP_CHIPS = COUNT_W'(65536);

  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Decode commands for this finger
  logic assign_hit;
  logic release_hit;
  logic clear;

  assign assign_hit  = i_cmd.assign_valid && (i_cmd.finger == FINGER_W'(INDEX));
  assign release_hit = i_cmd.release_valid && (i_cmd.finger == FINGER_W'(INDEX));
  assign clear       = assign_hit | release_hit;

  // Accept chips only while assigned
  logic active_r;
  logic take;

  assign take = i_taps.strobe && active_r && !clear;

  // Track the assignment
  logic [FREQ_W-1:0] base_freq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      base_freq_r <= '0;
    end else if (assign_hit) begin
      active_r    <= 1'b1;
      base_freq_r <= i_cmd.nco_freq;
    end else if (release_hit) begin
      active_r <= 1'b0;
    end
  end

  // Flag the first chip of every symbol. A timing step one chip earlier while
  // the generator waits on its start chip skips that chip, so a chip that
  // begins the next symbol index is flagged as well.
  logic                   have_index_r;
  logic [SYM_INDEX_W-1:0] next_index_r;
  logic                   sym_start;

  assign sym_start = i_code.sym_start || (have_index_r && i_code.sym_index == next_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) have_index_r <= 1'b0;
    else if (take) have_index_r <= 1'b1;
    if (take) next_index_r <= i_code.sym_index + 1'b1;
  end

  // Describe the latest chip
  logic                    chip_valid_r;
  logic [     INDEX_W-1:0] chip_index_r;
  logic [CODE_PHASE_W-1:0] code_phase_r;
  logic [      FINE_W-1:0] fine_r;
  logic                    sym_start_r;
  logic [        SF_W-1:0] chip_in_sym_r;
  logic [ SYM_INDEX_W-1:0] sym_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chip_valid_r  <= 1'b0;
      chip_index_r  <= '0;
      code_phase_r  <= '0;
      fine_r        <= '0;
      sym_start_r   <= 1'b0;
      chip_in_sym_r <= '0;
      sym_index_r   <= '0;
    end else begin
      chip_valid_r <= take;
      if (take) begin
        chip_index_r  <= i_taps.index;
        code_phase_r  <= i_code.epoch;
        fine_r        <= i_taps.fine;
        sym_start_r   <= sym_start;
        chip_in_sym_r <= i_code.chip_in_sym;
        sym_index_r   <= i_code.sym_index;
      end
    end
  end

  // Wipe the code off every tap
  logic signed [SAMPLE_W-1:0] tap_re [TAPS];
  logic signed [SAMPLE_W-1:0] tap_im [TAPS];
  logic signed [SAMPLE_W-1:0] wipe_re[TAPS];
  logic signed [SAMPLE_W-1:0] wipe_im[TAPS];

  assign tap_re[TAP_EARLY]  = i_taps.early.re;
  assign tap_im[TAP_EARLY]  = i_taps.early.im;
  assign tap_re[TAP_PROMPT] = i_taps.prompt.re;
  assign tap_im[TAP_PROMPT] = i_taps.prompt.im;
  assign tap_re[TAP_LATE]   = i_taps.late.re;
  assign tap_im[TAP_LATE]   = i_taps.late.im;

  for (genvar t = 0; t < TAPS; t++) begin : g_wipe
    assign wipe_re[t] = !i_code.chip ? tap_re[t] :
        (tap_re[t] == SAMPLE_MIN) ? SAMPLE_MAX : -tap_re[t];
    assign wipe_im[t] = !i_code.chip ? tap_im[t] :
        (tap_im[t] == SAMPLE_MIN) ? SAMPLE_MAX : -tap_im[t];
  end

  // Decide where each dump ends
  logic [COUNT_W-1:0] chips_r;
  logic               boundary;
  logic               close;

  assign boundary = i_symbol_locked ? sym_start : (chips_r >= i_cfg.dump_chips);
  assign close = (chips_r != '0) && (boundary || (chips_r == MAX_DUMP_CHIPS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chips_r <= '0;
    end else if (clear) begin
      chips_r <= '0;
    end else if (take) begin
      chips_r <= close ? COUNT_W'(1) : chips_r + COUNT_W'(1);
    end
  end

  // Split the dumps for the lock detector until symbol timing is known
  // A sub-dump holds at most half a symbol, so a data phase change can cancel
  // only part of the sub-dumps. Otherwise it holds half a dump but at least
  // 4 chips, because a shorter one keeps too little of the path's power.
  localparam logic [COUNT_W-1:0] MIN_SUB_CHIPS = COUNT_W'(4);

  logic [COUNT_W-1:0] half_dump;
  logic [COUNT_W-1:0] half_symbol;
  logic [COUNT_W-1:0] sub_length_r;
  logic [COUNT_W-1:0] sub_limit_r;
  logic [COUNT_W-1:0] sub_chips_r;
  logic               sub_close;

  assign half_dump   = COUNT_W'((COUNT_W + 1)'(i_cfg.dump_chips) + (COUNT_W + 1)'(1) >> 1);
  assign half_symbol = COUNT_W'(i_cfg.sf >> 1);
  assign sub_close   = close || (!i_symbol_locked && sub_chips_r >= sub_limit_r);

  // Register the length from the dump before the symbol limit
  // The dump length is compared before halving, so the add and the compare
  // run side by side.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sub_length_r <= '0;
      sub_limit_r  <= '0;
      sub_chips_r  <= '0;
    end else begin
      sub_length_r <= (i_cfg.dump_chips > (MIN_SUB_CHIPS << 1)) ? half_dump : MIN_SUB_CHIPS;
      sub_limit_r  <= (sub_length_r < half_symbol) ? sub_length_r : half_symbol;
      if (clear) begin
        sub_chips_r <= '0;
      end else if (take) begin
        sub_chips_r <= sub_close ? COUNT_W'(1) : sub_chips_r + COUNT_W'(1);
      end
    end
  end

  // Register the wiped chip
  logic                       wiped_valid_r;
  logic signed [SAMPLE_W-1:0] wiped_re_r      [TAPS];
  logic signed [SAMPLE_W-1:0] wiped_im_r      [TAPS];
  logic                       close_r;
  logic                       sub_close_r;
  logic                       aligned_r;
  logic                       closed_locked_r;
  logic        [ COUNT_W-1:0] closed_chips_r;
  logic        [ COUNT_W-1:0] sub_scale_r;
  wiped_chip_t                wiped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wiped_valid_r   <= 1'b0;
      close_r         <= 1'b0;
      sub_close_r     <= 1'b0;
      aligned_r       <= 1'b0;
      closed_locked_r <= 1'b0;
      closed_chips_r  <= '0;
      sub_scale_r     <= '0;
      wiped_r         <= '0;
      for (int t = 0; t < TAPS; t++) begin
        wiped_re_r[t] <= '0;
        wiped_im_r[t] <= '0;
      end
    end else begin
      wiped_valid_r <= take;
      close_r       <= take && close;
      sub_close_r   <= take && sub_close;
      wiped_r.valid <= take;
      if (take) begin
        aligned_r           <= sym_start;
        closed_locked_r     <= i_symbol_locked;
        closed_chips_r      <= chips_r;
        sub_scale_r         <= close ? chips_r : i_cfg.dump_chips;
        wiped_r.chip.re     <= wipe_re[TAP_PROMPT];
        wiped_r.chip.im     <= wipe_im[TAP_PROMPT];
        wiped_r.sym_start   <= sym_start;
        wiped_r.sym_mid     <= i_code.sym_mid;
        wiped_r.chip_in_sym <= i_code.chip_in_sym;
        wiped_r.sym_index   <= i_code.sym_index;
        for (int t = 0; t < TAPS; t++) begin
          wiped_re_r[t] <= wipe_re[t];
          wiped_im_r[t] <= wipe_im[t];
        end
      end
    end
  end

  assign o_wiped = wiped_r;

  // Accumulate and dump
  logic signed [ DUMP_W-1:0] acc_re_r       [TAPS];
  logic signed [ DUMP_W-1:0] acc_im_r       [TAPS];
  logic signed [ DUMP_W-1:0] dump_re_r      [TAPS];
  logic signed [ DUMP_W-1:0] dump_im_r      [TAPS];
  logic                      dump_valid_r;
  logic                      dump_aligned_r;
  logic                      dump_locked_r;
  logic        [COUNT_W-1:0] dump_chips_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dump_valid_r   <= 1'b0;
      dump_aligned_r <= 1'b0;
      dump_locked_r  <= 1'b0;
      dump_chips_r   <= '0;
      for (int t = 0; t < TAPS; t++) begin
        acc_re_r[t]  <= '0;
        acc_im_r[t]  <= '0;
        dump_re_r[t] <= '0;
        dump_im_r[t] <= '0;
      end
    end else if (clear) begin
      dump_valid_r <= 1'b0;
      for (int t = 0; t < TAPS; t++) begin
        acc_re_r[t] <= '0;
        acc_im_r[t] <= '0;
      end
    end else begin
      dump_valid_r <= close_r;
      if (close_r) begin
        dump_aligned_r <= aligned_r;
        dump_locked_r  <= closed_locked_r;
        dump_chips_r   <= closed_chips_r;
        for (int t = 0; t < TAPS; t++) begin
          dump_re_r[t] <= acc_re_r[t];
          dump_im_r[t] <= acc_im_r[t];
        end
      end
      if (wiped_valid_r) begin
        for (int t = 0; t < TAPS; t++) begin
          acc_re_r[t] <= close_r ? DUMP_W'(wiped_re_r[t]) : acc_re_r[t] + DUMP_W'(wiped_re_r[t]);
          acc_im_r[t] <= close_r ? DUMP_W'(wiped_im_r[t]) : acc_im_r[t] + DUMP_W'(wiped_im_r[t]);
        end
      end
    end
  end

  // Accumulate the prompt sub-dumps
  logic signed [ DUMP_W-1:0] sub_acc_re_r;
  logic signed [ DUMP_W-1:0] sub_acc_im_r;
  logic signed [ DUMP_W-1:0] sub_re_r;
  logic signed [ DUMP_W-1:0] sub_im_r;
  logic                      sub_valid_r;
  logic        [COUNT_W-1:0] sub_chips_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sub_valid_r     <= 1'b0;
      sub_acc_re_r    <= '0;
      sub_acc_im_r    <= '0;
      sub_re_r        <= '0;
      sub_im_r        <= '0;
      sub_chips_out_r <= '0;
    end else if (clear) begin
      sub_valid_r  <= 1'b0;
      sub_acc_re_r <= '0;
      sub_acc_im_r <= '0;
    end else begin
      sub_valid_r <= sub_close_r;
      if (sub_close_r) begin
        sub_re_r        <= sub_acc_re_r;
        sub_im_r        <= sub_acc_im_r;
        sub_chips_out_r <= sub_scale_r;
      end
      if (wiped_valid_r) begin
        sub_acc_re_r <= sub_close_r ? DUMP_W'(wiped_re_r[TAP_PROMPT]) :
            sub_acc_re_r + DUMP_W'(wiped_re_r[TAP_PROMPT]);
        sub_acc_im_r <= sub_close_r ? DUMP_W'(wiped_im_r[TAP_PROMPT]) :
            sub_acc_im_r + DUMP_W'(wiped_im_r[TAP_PROMPT]);
      end
    end
  end

  assign o_dump.valid       = dump_valid_r;
  assign o_dump.re          = dump_re_r[TAP_PROMPT];
  assign o_dump.im          = dump_im_r[TAP_PROMPT];
  assign o_dump.sym_aligned = dump_aligned_r;

  // Discriminator
  logic                     disc_valid;
  logic signed [DISC_W-1:0] disc;
  logic signed [DISC_W-1:0] disc_r;

  snf_finger_disc u_disc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear),
      .i_valid    (dump_valid_r),
      .i_dot      (i_cfg.dot_disc),
      .i_early_re (dump_re_r[TAP_EARLY]),
      .i_early_im (dump_im_r[TAP_EARLY]),
      .i_prompt_re(dump_re_r[TAP_PROMPT]),
      .i_prompt_im(dump_im_r[TAP_PROMPT]),
      .i_late_re  (dump_re_r[TAP_LATE]),
      .i_late_im  (dump_im_r[TAP_LATE]),
      .o_valid    (disc_valid),
      .o_disc     (disc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disc_r <= '0;
    end else if (assign_hit) begin
      disc_r <= '0;
    end else if (disc_valid) begin
      disc_r <= disc;
    end
  end

  // Weight of the dump in the loop
  logic       weight_valid;
  logic [3:0] weight_shift;

  snf_finger_weight u_weight (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear),
      .i_valid    (dump_valid_r),
      .i_locked   (dump_locked_r),
      .i_prompt_re(dump_re_r[TAP_PROMPT]),
      .i_prompt_im(dump_im_r[TAP_PROMPT]),
      .o_valid    (weight_valid),
      .o_shift    (weight_shift)
  );

  // Loop filter
  logic                      step_valid;
  logic signed [PHASE_W-1:0] phase_step;
  logic                      freq_valid;
  logic        [ FREQ_W-1:0] freq;

  snf_finger_loop u_loop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_valid     (disc_valid),
      .i_disc      (disc),
      .i_shift     (weight_shift),
      .i_k1        (i_cfg.dll_k1),
      .i_k2        (i_cfg.dll_k2),
      .i_base_freq (base_freq_r),
      .o_step      (step_valid),
      .o_phase_step(phase_step),
      .o_freq_valid(freq_valid),
      .o_freq      (freq)
  );

  // Lock detector
  logic [7:0] lock_count;
  logic       lock_faint;

  snf_finger_lock u_lock (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_assign    (assign_hit),
      .i_release   (release_hit),
      .i_valid     (dump_valid_r),
      .i_prompt_re (dump_re_r[TAP_PROMPT]),
      .i_prompt_im (dump_im_r[TAP_PROMPT]),
      .i_chips     (dump_chips_r),
      .i_locked    (dump_locked_r),
      .i_sub_valid (sub_valid_r),
      .i_sub_re    (sub_re_r),
      .i_sub_im    (sub_im_r),
      .i_sub_chips (sub_chips_out_r),
      .i_dump_chips(i_cfg.dump_chips),
      .i_sub_limit (sub_limit_r),
      .i_sf        (i_cfg.sf),
      .i_dwell     (i_cfg.lock_dwell),
      .i_thresh    (i_cfg.lock_thresh),
      .i_target    (i_cfg.agc_target),
      .i_max       (i_cfg.lock_max),
      .o_count     (lock_count),
      .o_faint     (lock_faint)
  );

  // Drive the timing NCO
  assign o_nco.arm            = assign_hit;
  assign o_nco.start_index    = i_cmd.start_index;
  assign o_nco.start_phase    = i_cmd.nco_phase;
  assign o_nco.freq           = assign_hit ? i_cmd.nco_freq : freq;
  assign o_nco.stop           = release_hit;
  assign o_nco.step           = step_valid && active_r && !clear;
  assign o_nco.phase_step     = phase_step;
  assign o_nco.freq_valid     = freq_valid && active_r && !clear;

  // Report status
  assign o_status.active      = active_r;
  assign o_status.locked      = active_r && (lock_count != '0);
  assign o_status.lock_count  = lock_count;
  assign o_status.lock_faint  = lock_faint;
  assign o_status.chip_valid  = chip_valid_r;
  assign o_status.chip_index  = chip_index_r;
  assign o_status.code_phase  = code_phase_r;
  assign o_status.fine        = fine_r;
  assign o_status.sym_start   = sym_start_r;
  assign o_status.chip_in_sym = chip_in_sym_r;
  assign o_status.sym_index   = sym_index_r;
  assign o_status.disc        = disc_r;
  assign o_status.nco_freq    = freq;

`ifndef SYNTHESIS
  default disable iff (!i_rst_n);

  // Chips only while assigned
  a_strobe_active :
  assert property (@(posedge i_clk) i_taps.strobe |-> active_r);

  // Assign and release never together
  a_cmd_exclusive :
  assert property (@(posedge i_clk) !(assign_hit && release_hit));

  // Phase steps under half a chip
  a_step_limit :
  assert property (@(posedge i_clk) o_nco.step |->
      (o_nco.phase_step < PHASE_W'(1 << (PHASE_W - 2))) &&
      (o_nco.phase_step > -PHASE_W'(1 << (PHASE_W - 2))));

  // Dumps never longer than the ceiling
  a_dump_length :
  assert property (@(posedge i_clk) chips_r <= MAX_DUMP_CHIPS);

  // Sub-dumps never span two dumps
  a_sub_length :
  assert property (@(posedge i_clk) sub_chips_r <= chips_r);

  // Every discriminator output meets its weight
  a_weight_aligned :
  assert property (@(posedge i_clk) weight_valid == disc_valid);

  // Known outputs out of reset
  a_known_control :
  assert property (@(posedge i_clk) !$isunknown(
      {o_nco.arm, o_nco.stop, o_nco.step, o_nco.freq_valid, o_wiped.valid, o_dump.valid}
  ));

  a_known_status :
  assert property (@(posedge i_clk) !$isunknown(o_status));

  a_known_wiped :
  assert property (@(posedge i_clk) o_wiped.valid |-> !$isunknown(o_wiped));

  a_known_dump :
  assert property (@(posedge i_clk) o_dump.valid |-> !$isunknown(o_dump));

  a_known_nco :
  assert property (@(posedge i_clk) (o_nco.step || o_nco.freq_valid) |-> !$isunknown(o_nco));
`endif

endmodule
