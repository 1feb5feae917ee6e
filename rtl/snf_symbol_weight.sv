// Sunfish-DSSS combining weights

module snf_symbol_weight
  import snf_pkg::*;
#(
    parameter int SHIFT_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    input logic [NUM_FINGERS-1:0]               i_event_valid,
    input logic [NUM_FINGERS-1:0][CORDIC_W-1:0] i_event_power,
    input logic [NUM_FINGERS-1:0]               i_active,

    output logic [NUM_FINGERS-1:0][SHIFT_W-1:0] o_shift
);

  localparam int WINDOW_LOG2 = 6;
  localparam int READY_LOG2 = 4;
  localparam int COUNT_W = WINDOW_LOG2 + 1;
  localparam int FRACTION_W = 8;
  localparam int MEAN_W = CORDIC_W + FRACTION_W;
  localparam int SQUARE_W = 2 * CORDIC_W;
  localparam int LOG_W = 9;
  localparam int RATIO_W = LOG_W + 1;
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = '1;

  typedef logic [CORDIC_W-1:0] power_t;
  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [LOG_W-1:0] log_t;
  typedef logic signed [RATIO_W-1:0] ratio_t;

  // Eighths of log2, from the leading one and the three bits below it
  function automatic log_t log2_eighths(square_t value);
    int position;
    position = 0;
    for (int b = 0; b < SQUARE_W; b++) begin
      if (value[b]) position = b;
    end
    return log_t'(position * 8) + log_t'((value << (SQUARE_W - 1 - position)) >> (SQUARE_W - 4)) -
        log_t'(8);
  endfunction

  // Update shift of the running means, 2^-floor(log2 n) up to the window
  function automatic logic [2:0] ramp(logic [COUNT_W-1:0] n);
    logic [2:0] shift;
    shift = '0;
    for (int b = 0; b < COUNT_W; b++) begin
      if (n[b]) shift = 3'(b);
    end
    return shift;
  endfunction

  logic   [NUM_FINGERS-1:0] reset;
  logic   [NUM_FINGERS-1:0] ready_r;
  ratio_t [NUM_FINGERS-1:0] ratio_r;

  assign reset = {NUM_FINGERS{!i_rst_n || i_clear}} | ~i_active;

  for (genvar f = 0; f < NUM_FINGERS; f++) begin : g_finger
    logic [COUNT_W-1:0] count_r;
    logic [MEAN_W-1:0] mean_r;
    square_t variance_r;
    logic [5:0] valid_r;
    logic take;
    logic [COUNT_W-1:0] count_at_r;
    logic [COUNT_W-1:0] count_before_r;
    square_t variance_at_r;
    logic settled_r;
    logic signed [MEAN_W:0] mean_step_r;
    power_t deviation_r;
    square_t deviation_square_r;
    square_t mean_square_r;
    logic signed [SQUARE_W:0] variance_step_r;
    square_t amplitude4_r;

    // Skip a symbol that follows the last one taken within two cycles, which
    // only a frame move can cause, because the steps below share registers.
    assign take = i_event_valid[f] && valid_r[1:0] == '0;

    // Step 1: distance of the power from the mean
    always_ff @(posedge i_clk) begin
      if (take) begin
        mean_step_r <= $signed({1'b0, i_event_power[f], FRACTION_W'(0)}) - $signed({1'b0, mean_r});
        count_at_r  <= count_r;
      end
    end

    // Step 2: move the mean and fold the distance
    logic signed [MEAN_W:0] whole_step;

    assign whole_step = mean_step_r >>> FRACTION_W;

    always_ff @(posedge i_clk) begin
      if (valid_r[0]) begin
        deviation_r <= whole_step < 0 ? power_t'(-whole_step) : power_t'(whole_step);
      end
    end

    // Step 3: square the distance and the mean
    always_ff @(posedge i_clk) begin
      if (valid_r[1]) begin
        deviation_square_r <= deviation_r * deviation_r;
        mean_square_r <= mean_r[MEAN_W-1-:CORDIC_W] * mean_r[MEAN_W-1-:CORDIC_W];
        count_before_r <= count_at_r;
      end
    end

    // Step 4: distance of the square from the variance
    always_ff @(posedge i_clk) begin
      if (valid_r[2]) begin
        variance_step_r <= $signed({1'b0, deviation_square_r}) - $signed({1'b0, variance_r});
      end
    end

    // Step 5: fourth power of the amplitude, mean squared less the variance
    always_ff @(posedge i_clk) begin
      if (valid_r[4]) begin
        amplitude4_r <= (mean_square_r > variance_r) ? mean_square_r - variance_r : square_t'(1);
        variance_at_r <= variance_r == '0 ? square_t'(1) : variance_r;
        settled_r <= count_before_r >= COUNT_W'((1 << READY_LOG2) - 1);
      end
    end

    // Step 6: log2 of amplitude squared over variance
    always_ff @(posedge i_clk) begin
      if (reset[f]) begin
        ready_r[f] <= 1'b0;
      end else if (valid_r[5]) begin
        ready_r[f] <= settled_r;
      end
    end

    log_t amplitude4_log;
    log_t variance_log;

    assign amplitude4_log = log2_eighths(amplitude4_r);
    assign variance_log   = log2_eighths(variance_at_r);

    always_ff @(posedge i_clk) begin
      if (valid_r[5]) begin
        ratio_r[f] <= (ratio_t'(amplitude4_log) >>> 1) - ratio_t'(variance_log);
      end
    end

    // Counts, means and pipeline control
    always_ff @(posedge i_clk) begin
      if (reset[f]) begin
        count_r <= '0;
        mean_r <= '0;
        variance_r <= '0;
        valid_r <= '0;
      end else begin
        valid_r <= {valid_r[4:0], take};
        if (take && count_r != COUNT_W'(1 << WINDOW_LOG2)) count_r <= count_r + 1'b1;
        if (valid_r[0]) begin
          mean_r <= MEAN_W'($signed({1'b0, mean_r}) + (mean_step_r >>> ramp(count_at_r + 1'b1)));
        end
        if (valid_r[3] && count_before_r != '0) begin
          variance_r <=
              SQUARE_W'($signed({1'b0, variance_r}) + (variance_step_r >>> ramp(count_before_r)));
        end
      end
    end
  end

  // Shift every ready finger by its distance below the best one, in whole octaves
  ratio_t best;
  logic   any_ready;

  always_comb begin
    best = '0;
    any_ready = 1'b0;
    for (int f = 0; f < NUM_FINGERS; f++) begin
      if (ready_r[f] && (!any_ready || ratio_r[f] > best)) begin
        best = ratio_r[f];
        any_ready = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      ratio_t octaves;
      octaves = (best - ratio_r[f]) >>> 3;
      if (reset[f] || !ready_r[f]) o_shift[f] <= '0;
      else if (octaves > ratio_t'(SHIFT_MAX)) o_shift[f] <= SHIFT_MAX;
      else o_shift[f] <= SHIFT_W'(octaves);
    end
  end

`ifndef SYNTHESIS
  a_shift_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_shift))
  else $error("snf_symbol_weight: unknown shift");
`endif

endmodule
