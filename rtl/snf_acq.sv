// Acquisition engine

module snf_acq
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Samples from the frontend
    input logic                  i_valid,
    input sample_t               i_sample,
    input logic    [INDEX_W-1:0] i_index,

    // Configuration, of which only the acquisition and code fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Run command
    input  acq_cmd_t i_cmd,
    input  logic     i_cmd_valid,
    output logic     o_cmd_ready,
    input  logic     i_abort,

    // Acquisition generator
    output logic       o_ref_req,
    input  ref_chips_t i_ref,
    input  code_chip_t i_ref_code,

    // Run result
    output acq_result_t o_result
);

  localparam int START_SHORT = 16;
  localparam int START_LONG = 576;
  localparam logic [INDEX_W-1:0] START_SHORT_INDEX = INDEX_W'(START_SHORT);
  localparam logic [INDEX_W-1:0] START_LONG_INDEX = INDEX_W'(START_LONG);
  localparam int CHIPS_W = OFFSET_W + 1;
  localparam int SLIP_W = 26;
  localparam int SLIP_FRACTION = 24;
  localparam int SEGMENTS_W = 5;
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
    REF_PATH      = 2'd2
  } ref_kind_e;

  typedef struct packed {
    logic                run_end;
    logic                first;
    logic                last;
    logic [OFFSET_W-1:0] offset;
  } tag_t;

  localparam int TAG_W = $bits(tag_t);

  state_e state_r;
  logic accept;
  logic abort;

  // Input registers
  logic in_valid_r;
  sample_t in_sample_r;
  logic [INDEX_W-1:0] in_index_r;
  logic [INDEX_W-1:0] newest_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_valid_r <= 1'b0;
    else in_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_sample_r <= i_sample;
      in_index_r  <= i_index;
    end
    if (in_valid_r) newest_index_r <= in_index_r;
  end

  // Evaluations owed to the newest samples of the delay line, two after a backward window
  // move until a cycle without a sample lets the filter catch up
  logic [1:0] pending_r;
  logic eval;
  logic lag;
  logic rewind;
  logic [INDEX_W-1:0] eval_index;

  assign eval = (pending_r != 2'd0);
  assign lag = pending_r[1];
  assign eval_index = newest_index_r - INDEX_W'(lag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_r <= 2'd0;
    else pending_r <= pending_r - 2'(eval) + 2'(rewind) + 2'(in_valid_r);
  end

  // Run setup latched at acceptance
  ref_kind_e kind;
  ref_kind_e kind_r;
  acq_run_e mode_r;
  logic [NUM_PEAKS-1:0] verify_mask_r;
  cell_t [NUM_PEAKS-1:0] verify_location_r;
  logic [SEGMENTS_W-1:0] segments_r;
  logic [OFFSET_W:0] window_r;
  logic [4:0] mag_shift_r;
  logic signed [SLIP_W-1:0] slip_r;
  logic [CODE_PHASE_W-1:0] period_r;
  logic [ACQ_DWELLS_W-1:0] dwells_last_r;
  logic [OFFSET_W:0] window_last_r;
  logic [INDEX_W-1:0] accept_index_r;
  logic long_start_r;
  logic [INDEX_W-1:0] target_r;
  logic [INDEX_W-1:0] target_next_r;

  logic held_valid_r;
  ref_kind_e held_kind_r;
  logic [SEGMENTS_W-1:0] held_segments_r;
  logic [CODE_PHASE_W-1:0] held_period_r;
  logic reuse;
  logic load;
  logic round_skip;
  logic [CHIPS_W-1:0] length;
  logic [CHIPS_W-1:0] live;

  logic ref_ready;
  logic ref_load;
  logic ref_advance;
  logic [CHIPS_W-1:0] advance_chips;
  logic ref_swap;
  logic [ACQ_CHIPS-1:0] ref_weight;
  logic [ACQ_CHIPS-1:0] ref_mask;
  logic [CODE_PHASE_W-1:0] ref_phase;
  logic [CODE_PHASE_W-1:0] fetched_epoch;

  assign o_cmd_ready = (state_r == ST_IDLE) && ref_ready;
  assign accept = i_cmd_valid && o_cmd_ready;
  assign abort = i_abort;

  // Choose the reference for the run
  always_comb begin
    kind = REF_PERIODIC;
    if (i_cmd.mode == ACQ_RUN_PATH) kind = REF_PATH;
    else if (i_cfg.triggered) kind = REF_TRIGGERED;
    reuse = held_valid_r && (held_kind_r == kind) && (kind != REF_PATH) &&
        (held_segments_r == i_cfg.acq_segments) && (held_period_r == i_cfg.code_period) &&
        (i_ref_code.epoch == fetched_epoch);
    load = !reuse;
    round_skip = reuse && (kind == REF_PERIODIC) && i_cmd.new_round;
    length = CHIPS_W'(i_cfg.acq_segments) << $clog2(ACQ_SEGMENT_CHIPS);
    live = length;
    if (kind == REF_PATH && i_cfg.sf < SF_W'(length)) live = CHIPS_W'(i_cfg.sf);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r <= REF_PERIODIC;
      mode_r <= ACQ_RUN_SEARCH;
      dwells_last_r <= '0;
      window_last_r <= '0;
      accept_index_r <= '0;
      long_start_r <= 1'b0;
      verify_mask_r <= '0;
      verify_location_r <= '0;
      segments_r <= SEGMENTS_W'(1);
      window_r <= '0;
      mag_shift_r <= '0;
      slip_r <= '0;
      period_r <= '0;
    end else if (accept) begin
      kind_r <= kind;
      mode_r <= i_cmd.mode;
      dwells_last_r <= i_cmd.dwells - ACQ_DWELLS_W'(1);
      window_last_r <= i_cfg.acq_window - CHIPS_W'(1);
      accept_index_r <= i_index;
      long_start_r <= load || round_skip;
      verify_mask_r <= i_cmd.verify_mask;
      verify_location_r <= i_cmd.verify_location;
      segments_r <= i_cfg.acq_segments;
      window_r <= i_cfg.acq_window;
      mag_shift_r <= i_cfg.acq_mag_shift;
      slip_r <= SLIP_W'(i_cfg.acq_slip);
      period_r <= i_cfg.code_period;
    end
  end

  // Index of the first dwell's offset 0, ready one cycle after acceptance
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r <= '0;
      target_next_r <= '0;
    end else begin
      target_r <= accept_index_r + (long_start_r ? START_LONG_INDEX : START_SHORT_INDEX);
      target_next_r <= accept_index_r +
          (long_start_r ? START_LONG_INDEX + INDEX_W'(1) : START_SHORT_INDEX + INDEX_W'(1));
    end
  end

  // Dwell sequencing
  logic [OFFSET_W:0] offset_r;
  logic [ACQ_DWELLS_W-1:0] dwell_r;
  logic [SLIP_FRACTION-1:0] slip_frac_r;
  logic skip_r;
  logic step;
  logic step_start;
  logic window_end;
  logic last_dwell;
  logic boundary;
  logic run_end;
  logic signed [SLIP_W-1:0] slip_sum;
  logic move_later;
  logic move_earlier;

  assign step_start = (state_r == ST_START) && eval &&
      (newest_index_r == (lag ? target_next_r : target_r));
  assign step = step_start || ((state_r == ST_RUN) && eval && !skip_r);
  assign window_end = (offset_r == window_last_r);
  assign last_dwell = (dwell_r == dwells_last_r);
  assign boundary = step && window_end && !last_dwell;
  assign run_end = step && window_end && last_dwell;

  // Integrate the code-rate slip, move the window when a whole offset is crossed. The integral
  // starts at one half, so the window follows the drift rounded to the nearest offset.
  assign slip_sum = $signed({2'b00, slip_frac_r}) + slip_r;
  assign move_later = !slip_sum[SLIP_W-1] && slip_sum[SLIP_FRACTION];
  assign move_earlier = slip_sum[SLIP_W-1];
  assign rewind = boundary && move_earlier;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort || accept) begin
      offset_r <= '0;
      dwell_r <= '0;
      slip_frac_r <= SLIP_HALF;
      skip_r <= 1'b0;
    end else if (step) begin
      if (window_end) begin
        offset_r <= '0;
        dwell_r <= dwell_r + ACQ_DWELLS_W'(1);
        slip_frac_r <= slip_sum[SLIP_FRACTION-1:0];
        skip_r <= move_later;
      end else begin
        offset_r <= offset_r + CHIPS_W'(1);
      end
    end else if ((state_r == ST_RUN) && eval) begin
      skip_r <= 1'b0;
    end
  end

  // Run state
  logic peaks_done;
  logic fetch_swap;

  assign fetch_swap = (state_r == ST_FETCH) && ref_ready && !abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE:   if (accept) state_r <= ST_FETCH;
        ST_FETCH:  if (fetch_swap) state_r <= ST_START;
        ST_START:  if (step_start) state_r <= run_end ? ST_FINISH : ST_RUN;
        ST_RUN:    if (run_end) state_r <= ST_FINISH;
        ST_FINISH: if (peaks_done) state_r <= ST_IDLE;
        default:   state_r <= ST_IDLE;
      endcase
    end
  end

  // Held reference between runs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      held_valid_r <= 1'b0;
      held_kind_r <= REF_PERIODIC;
      held_segments_r <= '0;
      held_period_r <= '0;
    end else if (accept) begin
      held_valid_r <= 1'b0;
    end else if ((state_r == ST_FINISH) && peaks_done) begin
      held_valid_r <= (kind_r != REF_PATH);
      held_kind_r <= kind_r;
      held_segments_r <= segments_r;
      held_period_r <= period_r;
    end
  end

  // Reference operations
  assign ref_load = accept && load && !abort;
  assign ref_advance = (accept && round_skip && !abort) ||
      ((fetch_swap || (boundary && !abort)) && (kind_r == REF_PERIODIC));
  assign advance_chips = accept ? (i_cfg.acq_window >> 1) : (window_r >> 1);
  assign ref_swap = fetch_swap || (boundary && !abort && (kind_r == REF_PERIODIC));

  snf_acq_ref u_ref (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_load         (ref_load),
      .i_load_length  (length),
      .i_load_live    (live),
      .i_advance      (ref_advance),
      .i_advance_chips(advance_chips),
      .i_swap         (ref_swap),
      .i_drop         (abort),
      .i_period       (accept ? i_cfg.code_period : period_r),
      .o_ready        (ref_ready),
      .o_ref_req      (o_ref_req),
      .i_ref          (i_ref),
      .i_ref_code     (i_ref_code),
      .o_weight       (ref_weight),
      .o_mask         (ref_mask),
      .o_phase        (ref_phase),
      .o_fetched_epoch(fetched_epoch)
  );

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
      dwell_start_r <= eval_index;
      dwell_ref_r   <= ref_phase;
    end
  end

  // Matched filter
  tag_t step_tag;
  logic filter_valid;
  tag_t filter_tag;
  logic signed [10:0] segment_re[ACQ_SEGMENTS];
  logic signed [10:0] segment_im[ACQ_SEGMENTS];

  assign step_tag.run_end = run_end;
  assign step_tag.first = (dwell_r == '0);
  assign step_tag.last = last_dwell;
  assign step_tag.offset = offset_r[OFFSET_W-1:0];

  snf_acq_filter #(
      .TAG_W(TAG_W)
  ) u_filter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (abort),
      .i_shift     (in_valid_r),
      .i_sample    (in_sample_r),
      .i_in_shift  (i_cfg.acq_in_shift),
      .i_eval      (step),
      .i_lag       (lag),
      .i_tag       (step_tag),
      .i_weight    (ref_weight),
      .i_mask      (ref_mask),
      .i_segments  (segments_r),
      .o_valid     (filter_valid),
      .o_tag       (filter_tag),
      .o_segment_re(segment_re),
      .o_segment_im(segment_im)
  );

  // FFT and energy, the FFT output is read only by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic fft_valid;
  tag_t fft_tag;
  logic signed [15:0] fft_re[ACQ_BINS];
  logic signed [15:0] fft_im[ACQ_BINS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic energy_valid;
  tag_t energy_tag;
  logic [ACQ_CELL_W-1:0] energy[ACQ_BINS];

  snf_acq_fft #(
      .TAG_W(TAG_W)
  ) u_fft (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (abort),
      .i_valid     (filter_valid),
      .i_tag       (filter_tag),
      .i_segment_re(segment_re),
      .i_segment_im(segment_im),
      .i_mag_shift (mag_shift_r),
      .o_fft_valid (fft_valid),
      .o_fft_tag   (fft_tag),
      .o_fft_re    (fft_re),
      .o_fft_im    (fft_im),
      .o_valid     (energy_valid),
      .o_tag       (energy_tag),
      .o_energy    (energy)
  );

  // Accumulator
  logic final_valid;
  logic final_end;
  logic [OFFSET_W-1:0] final_offset;
  logic [ACQ_CELL_W-1:0] final_energy[ACQ_BINS];

  snf_acq_accum u_accum (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (abort),
      .i_valid (energy_valid),
      .i_first (energy_tag.first),
      .i_last  (energy_tag.last),
      .i_end   (energy_tag.run_end),
      .i_offset(energy_tag.offset),
      .i_energy(energy),
      .o_valid (final_valid),
      .o_end   (final_end),
      .o_offset(final_offset),
      .o_energy(final_energy)
  );

  // Peak list, noise and capture
  peak_t [NUM_PEAKS-1:0] peaks;
  logic  [  NOISE_W-1:0] noise;

  snf_acq_peaks u_peaks (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (abort),
      .i_start          (accept),
      .i_path           (kind_r == REF_PATH),
      .i_verify         (mode_r == ACQ_RUN_VERIFY),
      .i_verify_mask    (verify_mask_r),
      .i_verify_location(verify_location_r),
      .i_valid          (final_valid),
      .i_end            (final_end),
      .i_offset         (final_offset),
      .i_energy         (final_energy),
      .o_done           (peaks_done),
      .o_peak           (peaks),
      .o_noise          (noise)
  );

  // Result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_result <= '0;
    end else begin
      o_result.done <= (state_r == ST_FINISH) && peaks_done && !abort;
      if ((state_r == ST_FINISH) && peaks_done && !abort) begin
        o_result.mode <= mode_r;
        o_result.peak <= peaks;
        o_result.noise_sum <= noise;
        o_result.ref_phase <= dwell_ref_r;
        o_result.dwell_start <= dwell_start_r;
      end
    end
  end

`ifndef SYNTHESIS
  // Every accepted command ends in a result or an abort
  logic run_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_open_r <= 1'b0;
    else if (abort || o_result.done) run_open_r <= accept && !abort;
    else if (accept) run_open_r <= 1'b1;
  end

  a_no_command_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_IDLE) && run_open_r |-> o_result.done)
  else $error("snf_acq: command ended without a result");

  a_one_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !run_open_r || o_result.done)
  else $error("snf_acq: command accepted while a run is open");

  a_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result.done |-> !$isunknown(o_result))
  else $error("snf_acq: X on the result");

  a_lag_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r != 2'd3)
  else $error("snf_acq: two backward window moves without a gap in samples");

  a_reference_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_FETCH) && eval |-> (eval_index != target_r))
  else $error("snf_acq: first dwell reached before its reference was loaded");

  a_generator_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ref_advance && !accept |-> (i_ref_code.epoch == fetched_epoch))
  else $error("snf_acq: acquisition generator moved during a run");

  a_window_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept |-> (i_cfg.acq_window >= 12'd64) && (i_cfg.acq_window <= 12'd2048) &&
                   (i_cfg.acq_window[2:0] == 3'd0))
  else $error("snf_acq: acq_window %0d is not a multiple of 8 in 64..2048", i_cfg.acq_window);

  a_segments_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept |-> (i_cfg.acq_segments >= 5'd1) && (i_cfg.acq_segments <= 5'd16))
  else $error("snf_acq: acq_segments %0d outside 1..16", i_cfg.acq_segments);

  a_dwells_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept |-> (i_cmd.dwells >= 10'd1) && (i_cmd.dwells <= 10'd512))
  else $error("snf_acq: %0d dwells outside 1..512", i_cmd.dwells);

  a_slip_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> ($signed(
      i_cfg.acq_slip
  ) < 32'sh0100_0000) && ($signed(
      i_cfg.acq_slip
  ) > -32'sh0100_0000))
  else $error("snf_acq: acq_slip %0d is not below one offset per dwell", i_cfg.acq_slip);

  a_period_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept |-> (i_cfg.code_period >= CODE_PHASE_W'(2)))
  else $error("snf_acq: code_period %0d below 2", i_cfg.code_period);

  a_path_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && (i_cmd.mode == ACQ_RUN_PATH) |-> (i_cfg.sf != '0))
  else $error("snf_acq: path mode needs a spreading factor");

  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept |-> (i_cmd.mode != acq_run_e'(2'd3)))
  else $error("snf_acq: unknown run mode");
`endif

endmodule
