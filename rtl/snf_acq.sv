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

  localparam int CHIPS_W = OFFSET_W + 1;
  localparam int ANCHOR_W = SF_W + 1;
  localparam int SLOT_W = 4;
  localparam int SF_LOG_W = 3;
  localparam int MEAN_STAGES = 4;
  localparam int FILL_W = $clog2(2 * ACQ_CHIPS + 1);

  typedef struct packed {
    logic                run_end;
    logic                first;
    logic                last;
    logic [OFFSET_W-1:0] offset;
  } tag_t;

  localparam int TAG_W = $bits(tag_t);

  logic abort;

  assign abort = i_abort;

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
    if (i_valid) in_sample_r <= i_sample;
  end

  // Track the newest sample index. It resets to the index before sample 0, so that a run taken
  // before the first sample after reset finds its start ahead of the newest sample.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_index_r     <= '1;
      newest_index_r <= '1;
    end else begin
      if (i_valid) in_index_r <= i_index;
      if (in_valid_r) newest_index_r <= in_index_r;
    end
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

  // Run sequencer and command queue
  logic step;
  logic run_end;
  logic dwell_first;
  logic last_dwell;
  logic [OFFSET_W-1:0] dwell_offset;
  logic [3:0] in_shift;
  logic [FILL_W-1:0] fill;
  logic ref_ready;
  logic ref_load;
  logic [CHIPS_W-1:0] load_length;
  logic [CHIPS_W-1:0] load_live;
  logic [CODE_PHASE_W-1:0] load_period;
  logic ref_advance;
  logic [OFFSET_W:0] advance_chips;
  logic ref_anchor;
  logic [ANCHOR_W-1:0] anchor_min;
  logic ref_swap;
  logic slots_run;
  logic [SLOT_W-1:0] slot;
  logic [SF_LOG_W-1:0] sf_log;
  logic [ACQ_CHIPS-1:0] ref_weight;
  logic [ACQ_CHIPS-1:0] ref_mask;
  logic [CODE_PHASE_W-1:0] ref_phase;
  logic [CODE_PHASE_W-1:0] fetched_epoch;
  logic anchor_valid;
  logic [ANCHOR_W-1:0] anchor_chips;
  logic [4:0] segments;
  logic [4:0] mag_shift;
  logic path_run;
  logic whole_run;
  logic verify_run;
  logic [NUM_PEAKS-1:0] verify_mask;
  cell_t [NUM_PEAKS-1:0] verify_location;
  logic peaks_done;
  acq_run_e result_mode;
  logic [INDEX_W-1:0] result_start;
  logic [CODE_PHASE_W-1:0] result_ref;

  snf_acq_seq u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_index          (i_index),
      .i_cmd            (i_cmd),
      .i_cmd_valid      (i_cmd_valid),
      .o_cmd_ready      (o_cmd_ready),
      .i_abort          (abort),
      .i_eval           (eval),
      .i_lag            (lag),
      .i_newest_index   (newest_index_r),
      .i_eval_index     (eval_index),
      .o_rewind         (rewind),
      .o_step           (step),
      .o_run_end        (run_end),
      .o_first          (dwell_first),
      .o_last           (last_dwell),
      .o_offset         (dwell_offset),
      .o_in_shift       (in_shift),
      .i_fill           (fill),
      .i_ref_code       (i_ref_code),
      .i_ref_ready      (ref_ready),
      .i_ref_phase      (ref_phase),
      .i_fetched_epoch  (fetched_epoch),
      .i_anchor_valid   (anchor_valid),
      .i_anchor_chips   (anchor_chips),
      .o_ref_load       (ref_load),
      .o_load_length    (load_length),
      .o_load_live      (load_live),
      .o_period         (load_period),
      .o_ref_advance    (ref_advance),
      .o_advance_chips  (advance_chips),
      .o_ref_anchor     (ref_anchor),
      .o_anchor_min     (anchor_min),
      .o_ref_swap       (ref_swap),
      .o_slots          (slots_run),
      .o_slot           (slot),
      .o_sf_log         (sf_log),
      .o_segments       (segments),
      .o_mag_shift      (mag_shift),
      .o_path           (path_run),
      .o_verify         (verify_run),
      .o_verify_mask    (verify_mask),
      .o_verify_location(verify_location),
      .i_peaks_done     (peaks_done),
      .o_result_mode    (result_mode),
      .o_result_start   (result_start),
      .o_result_ref     (result_ref)
  );

  // Reference
  snf_acq_ref u_ref (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_load         (ref_load),
      .i_load_length  (load_length),
      .i_load_live    (load_live),
      .i_advance      (ref_advance),
      .i_advance_chips(advance_chips),
      .i_anchor       (ref_anchor),
      .i_anchor_min   (anchor_min),
      .i_sf           (i_cfg.sf),
      .i_swap         (ref_swap),
      .i_drop         (abort),
      .i_period       (load_period),
      .o_ready        (ref_ready),
      .i_slots        (slots_run),
      .i_slot         (slot),
      .i_sf_log       (sf_log),
      .o_anchor_valid (anchor_valid),
      .o_anchor_chips (anchor_chips),
      .o_ref_req      (o_ref_req),
      .i_ref          (i_ref),
      .i_ref_code     (i_ref_code),
      .o_weight       (ref_weight),
      .o_mask         (ref_mask),
      .o_phase        (ref_phase),
      .o_fetched_epoch(fetched_epoch)
  );


  // Matched filter
  tag_t step_tag;
  logic filter_valid;
  tag_t filter_tag;
  logic signed [10:0] segment_re[ACQ_SEGMENTS];
  logic signed [10:0] segment_im[ACQ_SEGMENTS];

  assign step_tag.run_end = run_end;
  assign step_tag.first = dwell_first;
  assign step_tag.last = last_dwell;
  assign step_tag.offset = dwell_offset;

  snf_acq_filter #(
      .TAG_W(TAG_W)
  ) u_filter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (abort),
      .i_shift     (in_valid_r),
      .i_sample    (in_sample_r),
      .i_in_shift  (in_shift),
      .o_fill      (fill),
      .i_eval      (step),
      .i_lag       (lag),
      .i_tag       (step_tag),
      .i_weight    (ref_weight),
      .i_mask      (ref_mask),
      .i_segments  (segments),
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
      .i_mag_shift (mag_shift),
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

  // Average the bins of a run with one symbol per segment. The sum of the 16 bin energies is 16
  // times the sum of the segment energies, so the mean adds the symbols noncoherently.
  logic [MEAN_STAGES-1:0] mean_valid_r;
  logic [MEAN_STAGES-1:0] mean_end_r;
  logic [OFFSET_W-1:0] mean_offset_r[MEAN_STAGES];
  logic [ACQ_CELL_W:0] pair_sum_r[ACQ_BINS/2];
  logic [ACQ_CELL_W+1:0] quad_sum_r[ACQ_BINS/4];
  logic [ACQ_CELL_W+2:0] half_sum_r[2];
  // The mean drops the four low bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ACQ_CELL_W+3:0] bin_sum_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic list_valid;
  logic list_end;
  logic [OFFSET_W-1:0] list_offset;
  logic [ACQ_CELL_W-1:0] list_energy[ACQ_BINS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      mean_valid_r <= '0;
      mean_end_r   <= '0;
    end else begin
      mean_valid_r <= {mean_valid_r[MEAN_STAGES-2:0], final_valid && slots_run};
      mean_end_r   <= {mean_end_r[MEAN_STAGES-2:0], final_end};
    end
  end

  always_ff @(posedge i_clk) begin
    mean_offset_r[0] <= final_offset;
    for (int i = 1; i < MEAN_STAGES; i++) mean_offset_r[i] <= mean_offset_r[i-1];
    for (int i = 0; i < ACQ_BINS / 2; i++) begin
      pair_sum_r[i] <= (ACQ_CELL_W + 1)'(final_energy[2*i]) + (ACQ_CELL_W + 1)'(final_energy[2*i+1]);
    end
    for (int i = 0; i < ACQ_BINS / 4; i++) begin
      quad_sum_r[i] <= (ACQ_CELL_W + 2)'(pair_sum_r[2*i]) + (ACQ_CELL_W + 2)'(pair_sum_r[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      half_sum_r[i] <= (ACQ_CELL_W + 3)'(quad_sum_r[2*i]) + (ACQ_CELL_W + 3)'(quad_sum_r[2*i+1]);
    end
    bin_sum_r <= (ACQ_CELL_W + 4)'(half_sum_r[0]) + (ACQ_CELL_W + 4)'(half_sum_r[1]);
  end

  // Give the peak search the mean in every bin, so the noise sum stays 16 times the cell sum
  always_comb begin
    if (slots_run) begin
      list_valid  = mean_valid_r[MEAN_STAGES-1];
      list_end    = mean_end_r[MEAN_STAGES-1];
      list_offset = mean_offset_r[MEAN_STAGES-1];
      for (int k = 0; k < ACQ_BINS; k++) list_energy[k] = bin_sum_r[ACQ_CELL_W+3:4];
    end else begin
      list_valid  = final_valid;
      list_end    = final_end;
      list_offset = final_offset;
      list_energy = final_energy;
    end
  end

  // Note a run with the whole reference
  // Such a run is a path run, which is never queued and takes no command while it runs, so the
  // last command taken names it until the peak search holds its setup.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      whole_run <= 1'b0;
    end else if (i_cmd_valid && o_cmd_ready) begin
      whole_run <= (i_cmd.mode == ACQ_RUN_PATH) && i_cmd.whole;
    end
  end

  // Peak list, noise and capture
  peak_t [NUM_PEAKS-1:0] peaks;
  peak_t                 centre;
  peak_t                 strongest;
  logic  [  NOISE_W-1:0] noise;

  snf_acq_peaks u_peaks (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (abort),
      .i_path           (path_run),
      .i_whole          (whole_run),
      .i_centre         (advance_chips[OFFSET_W-1:0]),
      .i_verify         (verify_run),
      .i_verify_mask    (verify_mask),
      .i_verify_location(verify_location),
      .i_valid          (list_valid),
      .i_end            (list_end),
      .i_offset         (list_offset),
      .i_energy         (list_energy),
      .o_done           (peaks_done),
      .o_peak           (peaks),
      .o_centre         (centre),
      .o_strongest      (strongest),
      .o_noise          (noise)
  );

  // Result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_result <= '0;
    end else begin
      o_result.done <= peaks_done && !abort;
      if (peaks_done && !abort) begin
        o_result.mode <= result_mode;
        o_result.peak <= peaks;
        o_result.centre <= centre;
        o_result.strongest <= strongest;
        o_result.noise_sum <= noise;
        o_result.ref_phase <= result_ref;
        o_result.dwell_start <= result_start;
      end
    end
  end

`ifndef SYNTHESIS
  a_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result.done |-> !$isunknown(o_result))
  else $error("snf_acq: X on the result");

  a_lag_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r != 2'd3)
  else $error("snf_acq: two backward window moves without a gap in samples");
`endif

endmodule
