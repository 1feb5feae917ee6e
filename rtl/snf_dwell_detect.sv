// Acquisition detection test

module snf_dwell_detect
  import snf_pkg::*;
#(
    localparam int PEAK_W = $clog2(NUM_PEAKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Run to test, held from i_start to o_done
    input logic                   i_start,
    input logic  [ NUM_PEAKS-1:0] i_mask,
    input peak_t [ NUM_PEAKS-1:0] i_peak,
    input logic  [   NOISE_W-1:0] i_noise_sum,
    input logic  [  THRESH_W-1:0] i_thresh,
    input logic  [    OFFSET_W:0] i_window,
    input logic                   i_flat_check,
    input logic                   i_growth_check,
    input logic  [ACQ_CELL_W-1:0] i_reference,

    // One verdict per masked peak
    output logic              o_eval_valid,
    output logic [PEAK_W-1:0] o_eval_index,
    output logic              o_eval_pass,

    // Summary
    output logic                 o_done,
    output logic [NUM_PEAKS-1:0] o_pass,
    output logic                 o_best_valid,
    output logic [   PEAK_W-1:0] o_best
);

  localparam int STEP_W = 4;
  localparam int FIRST_PEAK_STEP = 2;
  localparam int FIRST_COMPARE_STEP = 4;
  localparam int LAST_STEP = FIRST_COMPARE_STEP + NUM_PEAKS;
  localparam int PRODUCT_W = 32;

  logic                  busy_r;
  logic [    STEP_W-1:0] step_r;
  logic [  THRESH_W-1:0] thresh_r;
  logic [    OFFSET_W:0] window_r;
  logic [          15:0] mult_a;
  logic [          15:0] mult_b;
  logic [ PRODUCT_W-1:0] product_r;
  logic [ PRODUCT_W-1:8] low_r;
  logic [ PRODUCT_W-1:0] high_r;
  logic [ PRODUCT_W-1:0] energy_product_r;
  logic [   PRODUCT_W:0] thresh_high_r;
  logic [           7:0] thresh_low_r;
  logic [ PRODUCT_W-1:0] thresh_word;
  logic                  thresh_overflow;
  logic [    PEAK_W-1:0] multiply_index;
  logic [    PEAK_W-1:0] compare_index;
  logic                  compare_step;
  logic                  compare_valid;
  logic                  compare_pass;
  logic [ NUM_PEAKS-1:0] pass_r;
  logic                  best_valid_r;
  logic [    PEAK_W-1:0] best_r;
  logic [ACQ_CELL_W-1:0] best_energy_r;
  logic                  done_r;
  logic                  eval_valid_r;
  logic [    PEAK_W-1:0] eval_index_r;
  logic                  eval_pass_r;
  logic [ACQ_CELL_W+1:0] reference_r;
  logic                  growing;

  // Hold the configuration operands of a test
  // Take the threshold and the window into local flops at the start, because they arrive from the
  // configuration registers across the block and the multiplier leaves no room for that wire.
  // The threshold input follows the channel's mode, which can change while a test runs.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      thresh_r    <= i_thresh;
      window_r    <= i_window;
      reference_r <= {1'b0, i_reference, 1'b0} + {2'b00, i_reference};
    end
  end

  // Select multiplier operands
  assign multiply_index = PEAK_W'(step_r - STEP_W'(FIRST_PEAK_STEP));
  always_comb begin
    mult_a = thresh_r;
    mult_b = i_noise_sum[15:0];
    if (step_r == STEP_W'(1)) begin
      mult_b = i_noise_sum[31:16];
    end else if (step_r >= STEP_W'(FIRST_PEAK_STEP)) begin
      mult_a = i_peak[multiply_index].energy;
      mult_b = {window_r, 4'd0};
    end
  end

  // Form the threshold (T * noise) >> 8 as a 41-bit value
  assign thresh_word = {thresh_high_r[23:0], thresh_low_r};
  assign thresh_overflow = |thresh_high_r[PRODUCT_W:24];

  // Compare one peak per step
  assign compare_step = busy_r && step_r >= STEP_W'(FIRST_COMPARE_STEP);
  assign compare_index = PEAK_W'(step_r - STEP_W'(FIRST_COMPARE_STEP));
  assign compare_valid = compare_step && i_mask[compare_index];
  // Refuse every cell of a round whose strongest cell is more than 1.5 times the strongest of the
  // round before. The burst is still entering the filter, so the wider main lobe of the shorter sum
  // misplaces the carrier, and the weaker cells are its side cells, sidelobes and later paths.
  assign growing = {1'b0, i_peak[0].energy, 1'b0} > reference_r;
  assign compare_pass = compare_valid && i_peak[compare_index].valid && !thresh_overflow &&
      (energy_product_r >= thresh_word) && !(i_flat_check && i_peak[compare_index].flat) &&
      !(i_growth_check && growing);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      step_r        <= '0;
      pass_r        <= '0;
      best_valid_r  <= 1'b0;
      best_r        <= '0;
      best_energy_r <= '0;
      done_r        <= 1'b0;
      eval_valid_r  <= 1'b0;
      eval_index_r  <= '0;
      eval_pass_r   <= 1'b0;
    end else begin
      done_r       <= 1'b0;
      eval_valid_r <= compare_valid;
      eval_index_r <= compare_index;
      eval_pass_r  <= compare_pass;
      if (i_start) begin
        busy_r       <= 1'b1;
        step_r       <= '0;
        pass_r       <= '0;
        best_valid_r <= 1'b0;
      end else if (busy_r) begin
        step_r <= step_r + STEP_W'(1);
        if (compare_pass) begin
          pass_r[compare_index] <= 1'b1;
          if (!best_valid_r || i_peak[compare_index].energy > best_energy_r) begin
            best_valid_r  <= 1'b1;
            best_r        <= compare_index;
            best_energy_r <= i_peak[compare_index].energy;
          end
        end
        if (step_r == STEP_W'(LAST_STEP - 1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  // Multiplier and threshold pipeline
  always_ff @(posedge i_clk) begin
    product_r        <= mult_a * mult_b;
    energy_product_r <= product_r;
    if (step_r == STEP_W'(1)) low_r <= product_r[PRODUCT_W-1:8];
    if (step_r == STEP_W'(2)) high_r <= product_r;
    if (step_r == STEP_W'(3)) begin
      thresh_high_r <= {1'b0, high_r} + {17'd0, low_r[31:16]};
      thresh_low_r  <= low_r[15:8];
    end
  end

  assign o_eval_valid = eval_valid_r;
  assign o_eval_index = eval_index_r;
  assign o_eval_pass  = eval_pass_r;
  assign o_done       = done_r;
  assign o_pass       = pass_r;
  assign o_best_valid = best_valid_r;
  assign o_best       = best_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("snf_dwell_detect: start while busy");

  a_best_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && o_best_valid |-> o_pass[o_best])
  else $error("snf_dwell_detect: best candidate did not pass");
`endif

endmodule
