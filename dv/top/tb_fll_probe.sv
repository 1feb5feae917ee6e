// FLL first update probe

module tb_fll_probe
  import snf_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input channel_state_e               i_state,
    input finger_cmd_t                  i_finger_cmd,
    input carrier_cmd_t                 i_carrier_cmd,
    input finger_status_t               i_status,
    input wiped_chip_t                  i_wiped,
    input logic           [ FREQ_W-1:0] i_freq,
    input logic           [   SF_W-1:0] i_dump_chips,
    input logic                         i_angle_valid,
    input logic                         i_biased,
    input logic           [ANGLE_W-1:0] i_angle,
    input logic signed    [ANGLE_W-1:0] i_bias
);

  // With +fll_check=L, compare the angle of the first update after every hand-off with the turn
  // that the channel's carrier (+freq, in bins from the nominal) gives at the word in use between
  // the middles of finger 0's first two dumps, its prompt points weighted by the chip magnitudes,
  // and fail an error above L (4096 is a turn). The channel must carry little noise.
  int  limit = -1;
  real freq_bins = 0.0;
  int  updates = 0;
  int  wrong = 0;
  int  worst = 0;
  int  chips = 0;
  real sum_first = 0.0;
  real sum_second = 0.0;
  real weight_first = 0.0;
  real weight_second = 0.0;

  initial begin
    if (!$value$plusargs("fll_check=%d", limit)) limit = -1;
    void'($value$plusargs("freq=%f", freq_bins));
  end

  always @(negedge i_clk) begin
    real truth;
    real word;
    real turn;
    real point;
    real weight;
    int  corrected;
    int  error;

    // Note the word that the hand-off replaces, which the bias takes to be the search centre
    if (i_rst_n && limit >= 0 && i_state == CH_HANDOFF && i_carrier_cmd.set_valid) begin
      $display("[%0t] FLL probe: hand-off word %0d replaces %0d", $time,
               $signed(i_carrier_cmd.set_freq), $signed(i_freq));
    end

    // Sum the prompt points of finger 0's first two dumps after a hand-off
    if (i_state == CH_HANDOFF && i_finger_cmd.assign_valid && i_finger_cmd.finger == '0) begin
      chips = 0;
      sum_first = 0.0;
      sum_second = 0.0;
      weight_first = 0.0;
      weight_second = 0.0;
    end
    if (i_rst_n && i_status.chip_valid && chips < 2 * int'(i_dump_chips)) begin
      point  = real'(longint'(i_status.chip_index)) - real'(i_status.fine) / 32.0;
      weight = $sqrt(real'($signed(i_wiped.chip.re)) ** 2 + real'($signed(i_wiped.chip.im)) ** 2);
      if (chips < int'(i_dump_chips)) begin
        sum_first += weight * point;
        weight_first += weight;
      end else begin
        sum_second += weight * point;
        weight_second += weight;
      end
      chips++;
    end

    if (i_rst_n && limit >= 0 && i_angle_valid && i_biased) begin
      truth = freq_bins * 2097152.0;
      word = real'(longint'($signed(i_freq)));
      turn = (truth - word) * 4096.0 / 4294967296.0 *
          (sum_second / weight_second - sum_first / weight_first);
      corrected = int'($signed(i_angle - i_bias));
      error = corrected - int'($floor(turn + 0.5));
      if (error < 0) error = -error;
      updates++;
      if (error > worst) worst = error;
      $display(
          "[%0t] FLL first update: angle %0d, bias %0d, corrected %0d, channel turn %.1f over %.2f samples, error %0d (limit %0d)",
          $time, $signed(i_angle), i_bias, corrected, turn,
          sum_second / weight_second - sum_first / weight_first, error, limit);
      if (chips < 2 * int'(i_dump_chips)) begin
        $error("tb_fll_probe: first FLL update before finger 0's second dump");
      end else if (error > limit) begin
        wrong++;
        $error("tb_fll_probe: first FLL update %0d units off the channel's turn of %.1f", error,
               turn);
      end
    end
  end

  final begin
    if (limit >= 0) begin
      $display("tb_fll_probe: %0d first updates, %0d over the limit, largest error %0d", updates,
               wrong, worst);
      if (updates == 0) $error("tb_fll_probe: no first FLL update seen");
    end
  end

endmodule

bind snf_top tb_fll_probe u_fll_probe (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_state      (channel_state),
    .i_finger_cmd (finger_cmd),
    .i_carrier_cmd(carrier_cmd),
    .i_status     (finger_status[0]),
    .i_wiped      (wiped[0]),
    .i_freq       (u_carrier.freq_r),
    .i_dump_chips (u_carrier.i_cfg.dump_chips),
    .i_angle_valid(u_carrier.u_fll.angle_valid),
    .i_biased     (u_carrier.u_fll.angle_tag.biased),
    .i_angle      (u_carrier.u_fll.angle),
    .i_bias       (u_carrier.u_fll.bias_r)
);
