// Carrier automatic frequency control

module snf_carrier_afc
  import snf_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_start,
    input  diff_phase_t               i_diff,
    input  logic                      i_dqpsk,
    input  logic        [        3:0] i_avg_shift,
    input  logic        [        4:0] i_gain,
    input  logic        [   SF_W-1:0] i_sf,
    output logic signed [ANGLE_W-1:0] o_phase,
    output logic signed [ FREQ_W-1:0] o_step
);

  localparam int FRAC_W = 14;
  localparam int AVG_W = ANGLE_W + FRAC_W;
  localparam int ROUND_W = AVG_W + 1;
  localparam int SF_LOG_W = $clog2(SF_W + 1);
  localparam int SHIFT_W = 6;
  localparam int WORD_SHIFT = 3;

  logic                       running_r;
  logic                       accept;
  logic        [         2:0] valid_r;
  logic        [ ANGLE_W-1:0] folded;
  logic        [   AVG_W-1:0] sample_r;
  logic        [   AVG_W-1:0] diff_r;
  logic signed [   AVG_W-1:0] avg_r;
  logic signed [   AVG_W-1:0] avg_nxt;
  logic signed [ ROUND_W-1:0] round_half;
  logic signed [ ANGLE_W-1:0] rounded;
  logic signed [ ANGLE_W-1:0] phase_r;
  logic        [    SF_W-1:0] sf_less_one;
  logic        [SF_LOG_W-1:0] sf_log;
  logic        [SF_LOG_W-1:0] sf_log_r;
  logic        [ SHIFT_W-1:0] shift_r;
  logic signed [  FREQ_W-1:0] word_avg;
  logic signed [  FREQ_W-1:0] step_r;

  // Take a symbol while running
  assign accept = running_r && i_diff.valid && (i_diff.mag != '0) && !i_clear && !i_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
    end else if (i_clear) begin
      running_r <= 1'b0;
    end
  end

  // Multiply the phase by four (DQPSK) or two (DBPSK) to strip the data
  assign folded = i_dqpsk ? i_diff.phase << 2 : i_diff.phase << 1;

  always_ff @(posedge i_clk) begin
    sample_r <= {folded, {FRAC_W{1'b0}}};
    diff_r   <= sample_r - avg_r;
  end

  // Average the folded phase, wrapping modulo 2 pi
  // The difference is formed one cycle before the update, so symbols must be
  // at least two cycles apart.
  assign avg_nxt = avg_r + (signed'(diff_r) >>> i_avg_shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      avg_r <= '0;
    end else if (valid_r[1]) begin
      avg_r <= avg_nxt;
    end
  end

  // Divide back to the decision phase
  assign round_half = i_dqpsk ? ROUND_W'(1) <<< (FRAC_W + 1) : ROUND_W'(1) <<< FRAC_W;
  assign rounded = ANGLE_W'((ROUND_W'(avg_r) + round_half) >>> (i_dqpsk ? FRAC_W + 2 : FRAC_W + 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      phase_r <= '0;
    end else begin
      phase_r <= rounded;
    end
  end

  // Convert phase per symbol to a carrier word step
  assign sf_less_one = i_sf - SF_W'(1);

  always_comb begin
    sf_log = '0;
    for (int bit_index = 0; bit_index < SF_W; bit_index++) begin
      if (sf_less_one[bit_index]) sf_log = SF_LOG_W'(bit_index + 1);
    end
  end
  always_ff @(posedge i_clk) begin
    sf_log_r <= sf_log;
    shift_r  <= SHIFT_W'(sf_log_r) + SHIFT_W'(i_gain);
  end

  assign word_avg = FREQ_W'(avg_r) <<< (i_dqpsk ? WORD_SHIFT : WORD_SHIFT + 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      step_r <= '0;
    end else begin
      step_r <= '0;
      if (valid_r[2] && i_gain != '0) step_r <= word_avg >>> shift_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], accept};
    end
  end

  assign o_phase = phase_r;
  assign o_step  = step_r;

`ifndef SYNTHESIS
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_phase, o_step}));
  a_symbol_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |=> !accept);
  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_dqpsk ? (phase_r >= -512 && phase_r <= 512) : (phase_r >= -1024 && phase_r <= 1024)));
`endif

endmodule
