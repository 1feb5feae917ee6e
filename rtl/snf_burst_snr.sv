// Signal and noise sums and SNR estimate

module snf_burst_snr
  import snf_pkg::*;
#(
    localparam int SNR_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Data symbols of the burst
    input logic                       i_clear,
    input logic                       i_valid,
    input logic        [CORDIC_W-1:0] i_mag,
    input logic signed [ ANGLE_W-1:0] i_phase_error,

    // Estimate after the last symbol
    input  logic                    i_start,
    output logic                    o_done,
    output logic signed [SNR_W-1:0] o_snr
);

  localparam int SUM_W = 48;
  localparam int HALF_W = SUM_W / 2;
  localparam int TERM_W = CORDIC_W + ANGLE_W;
  localparam int DRAIN = 6;
  localparam int LOG_W = $clog2(SUM_W) + 8;

  logic                              valid_1_r;
  logic        [       CORDIC_W-1:0] mag_1_r;
  logic        [        ANGLE_W-1:0] error_1_r;
  logic                              valid_2_r;
  logic        [       CORDIC_W-1:0] mag_2_r;
  logic        [         TERM_W-1:0] term_2_r;
  logic        [         HALF_W-1:0] signal_low_r;
  logic                              signal_carry_r;
  logic        [         HALF_W-1:0] signal_high_r;
  logic        [         HALF_W-1:0] noise_low_r;
  logic                              noise_carry_r;
  logic        [         HALF_W-1:0] noise_high_r;
  logic        [         HALF_W-1:0] signal_add;
  logic        [         HALF_W-1:0] noise_add;
  logic        [$clog2(DRAIN+1)-1:0] drain_r;
  logic                              draining_r;
  logic                              log_start_r;
  logic                              signal_log_valid;
  logic        [          LOG_W-1:0] signal_log;
  logic                              noise_log_valid;
  logic        [          LOG_W-1:0] noise_log;
  logic                              done_r;
  logic signed [          SNR_W-1:0] snr_r;

  // Take |phase error| and the noise term mag * |phase error|
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
    end
    mag_1_r   <= i_mag;
    error_1_r <= i_phase_error[ANGLE_W-1] ? -i_phase_error : i_phase_error;
    mag_2_r   <= mag_1_r;
    term_2_r  <= TERM_W'(mag_1_r) * TERM_W'(error_1_r);
  end

  // Accumulate in two halves with the carry one cycle behind
  assign signal_add = valid_2_r ? HALF_W'(mag_2_r) : '0;
  assign noise_add  = valid_2_r ? HALF_W'(term_2_r) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      signal_low_r   <= '0;
      signal_carry_r <= 1'b0;
      signal_high_r  <= '0;
      noise_low_r    <= '0;
      noise_carry_r  <= 1'b0;
      noise_high_r   <= '0;
    end else begin
      {signal_carry_r, signal_low_r} <= {1'b0, signal_low_r} + {1'b0, signal_add};
      signal_high_r <= signal_high_r + HALF_W'(signal_carry_r);
      {noise_carry_r, noise_low_r} <= {1'b0, noise_low_r} + {1'b0, noise_add};
      noise_high_r <= noise_high_r + HALF_W'(valid_2_r ? term_2_r[TERM_W-1:HALF_W] : '0) +
          HALF_W'(noise_carry_r);
    end
  end

  // Wait for the last symbol to settle, then take both logarithms
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r  <= 1'b0;
      drain_r     <= '0;
      log_start_r <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      log_start_r <= 1'b0;
      if (i_start || i_clear) begin
        done_r <= 1'b0;
      end
      if (i_start) begin
        draining_r <= 1'b1;
        drain_r    <= ($clog2(DRAIN + 1))'(DRAIN);
      end else if (draining_r) begin
        if (drain_r == '0) begin
          draining_r  <= 1'b0;
          log_start_r <= 1'b1;
        end else begin
          drain_r <= drain_r - 1'b1;
        end
      end
      if (signal_log_valid) begin
        done_r <= 1'b1;
        snr_r  <= SNR_W'(signal_log) - SNR_W'(noise_log);
      end
    end
  end

  snf_burst_log2 #(
      .IN_W(SUM_W)
  ) u_signal_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_start_r),
      .i_value({signal_high_r, signal_low_r}),
      .o_valid(signal_log_valid),
      .o_log  (signal_log)
  );

  snf_burst_log2 #(
      .IN_W(SUM_W)
  ) u_noise_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_start_r),
      .i_value({noise_high_r, noise_low_r}),
      .o_valid(noise_log_valid),
      .o_log  (noise_log)
  );

  assign o_done = done_r;
  assign o_snr  = snr_r;

`ifndef SYNTHESIS
  a_logs_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) signal_log_valid == noise_log_valid)
  else $error("snf_burst_snr: logarithm pipelines out of step");
`endif

endmodule
