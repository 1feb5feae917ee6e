// Hand-off timing probe

module tb_handoff_probe
  import snf_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic           [    INDEX_W-1:0] i_index,
    input logic           [     OFFSET_W:0] i_window,
    input acq_result_t                      i_result,
    input channel_state_e                   i_state,
    input logic                             i_detect_start,
    input logic                             i_detect_done,
    input logic                             i_handoff_start,
    input logic                             i_handoff_done,
    input gen_cmd_t                         i_gen_cmd,
    input logic                             i_gen_valid,
    input logic                             i_gen_ready,
    input finger_cmd_t                      i_finger_cmd,
    input finger_status_t [NUM_FINGERS-1:0] i_finger_status,
    input carrier_cmd_t                     i_carrier_cmd,
    input logic                             i_handoff_event
);

  // Print every step from the deciding dwell to finger 0's first chip with
  // +handoff_trace=1, and fail a first chip later than N samples after that
  // dwell (N/2 chips, the last term of the periodic preamble formula) with
  // +handoff_check=1
  int trace = 0;
  int check = 0;
  longint cycle = 0;
  longint result_cycle = 0;
  longint last_sample = 0;
  longint start_index = 0;
  bit watching = 0;
  bit jumping = 0;
  bit waiting_chip = 0;
  int handoffs = 0;
  longint first = 0;
  longint after = 0;
  int late = 0;
  longint handoff_word = 0;
  channel_state_e state_previous = CH_IDLE;

  initial begin
    if (!$value$plusargs("handoff_trace=%d", trace)) trace = 0;
    if (!$value$plusargs("handoff_check=%d", check)) check = 0;
  end

  // Steps since the last result, printed once that result leads to a hand-off
  string steps[$];

  function automatic void show(string what);
    string line;
    line = $sformatf(
        "[%0t] hand-off step, result +%0d cycles, sample %0d (dwell end +%0d): %s",
        $time,
        cycle - result_cycle,
        longint'(i_index),
        longint'(i_index) - last_sample,
        what
    );
    if (watching || waiting_chip) begin
      if (trace != 0) $display("%s", line);
    end else begin
      steps.push_back(line);
    end
  endfunction

  always @(negedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      watching     = 0;
      jumping      = 0;
      waiting_chip = 0;
    end else begin
      // Keep the last dwell of every search or verify result
      if (i_result.done && i_result.mode != ACQ_RUN_PATH && !watching && !waiting_chip) begin
        result_cycle = cycle;
        last_sample  = longint'(i_result.dwell_start) + longint'(i_window) - 1;
        steps.delete();
        show($sformatf(
             "result of the deciding dwell, peak 0 at offset %0d bin %0d, energies %0d %0d %0d%s, noise sum %0d",
             i_result.peak[0].location.offset,
             i_result.peak[0].location.bin,
             i_result.peak[0].energy_below,
             i_result.peak[0].energy,
             i_result.peak[0].energy_above,
             i_result.peak[0].flat ? " (flat)" : "",
             i_result.noise_sum
             ));
      end

      // Report the centre cell of every preamble run and every word that the carrier check sets
      if (i_result.done && i_result.mode == ACQ_RUN_PATH && i_result.centre.valid) begin
        $display(
            "[%0t] preamble run: centre offset %0d bin %0d, energies %0d %0d %0d%s, noise sum %0d",
            $time, i_result.centre.location.offset, i_result.centre.location.bin,
            i_result.centre.energy_below, i_result.centre.energy, i_result.centre.energy_above,
            i_result.centre.flat ? " (flat)" : "", i_result.noise_sum);
      end
      if (i_carrier_cmd.set_valid && i_state == CH_HANDOFF) begin
        handoff_word = longint'($signed(i_carrier_cmd.set_freq));
      end
      if (i_carrier_cmd.set_valid && i_state inside {CH_TRACK, CH_REACQ}) begin
        $display(
            "[%0t] carrier check: word %0d of the hand-off moved to %0d (%.3f bins) on sample %0d",
            $time, handoff_word, $signed(i_carrier_cmd.set_freq), real'(longint'($signed
            (i_carrier_cmd.set_freq)) - handoff_word) / 2097152.0, longint'(i_index));
      end

      if (i_state == CH_HANDOFF && state_previous != CH_HANDOFF) begin
        if (trace != 0) begin
          $display("[%0t] hand-off: deciding dwell ends on sample %0d", $time, last_sample);
          foreach (steps[i]) $display("%s", steps[i]);
        end
        steps.delete();
        watching = 1;
      end
      if (watching && i_state == CH_SEARCH) watching = 0;

      if (i_state inside {CH_SEARCH, CH_VERIFY, CH_HANDOFF} || waiting_chip) begin
        if (i_detect_done) show("detection verdict");
        if (i_handoff_start) show("arithmetic started");
        if (i_handoff_done) show("arithmetic done");
        if (i_gen_valid && i_gen_cmd.op == GEN_JUMP && i_gen_cmd.gen == '0 && i_gen_ready) begin
          show($sformatf("jump of generator 0 to phase %0d accepted", i_gen_cmd.phase));
          jumping = 1;
        end else if (jumping && i_gen_ready) begin
          show("jump done, generator ready");
          jumping = 0;
        end
        if (i_finger_cmd.assign_valid && i_finger_cmd.finger == '0) begin
          start_index = longint'(i_finger_cmd.start_index);
          show($sformatf("finger 0 assigned, start index %0d", start_index));
          waiting_chip = 1;
        end
        if (i_carrier_cmd.set_valid) show($sformatf("carrier word %0d", i_carrier_cmd.set_freq));
        if (i_carrier_cmd.fll_start) show("FLL start");
        if (i_handoff_event) begin
          show("hand-off event");
          watching = 0;
        end
        if (waiting_chip && i_finger_status[0].chip_valid) begin
          first = longint'(i_finger_status[0].chip_index);
          after = first - last_sample;
          handoffs++;
          show($sformatf("finger 0 first chip on sample %0d", first));
          $display(
              "[%0t] hand-off %0d: finger 0 starts on sample %0d, %0d samples after the deciding dwell (limit %0d)",
              $time, handoffs, first, after, int'(i_window));
          if (after > longint'(i_window)) late++;
          if (check != 0 && after > longint'(i_window)) begin
            $error(
                "tb_handoff_probe: finger 0 starts %0d samples after the deciding dwell, over N = %0d",
                after, int'(i_window));
          end
          waiting_chip = 0;
          jumping      = 0;
        end
      end
    end
    state_previous = i_state;
  end

  final begin
    if (check != 0) begin
      $display("tb_handoff_probe: %0d hand-offs, %0d with finger 0 later than N samples", handoffs,
               late);
    end
  end

endmodule

bind snf_dwell tb_handoff_probe u_handoff_probe (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_index        (i_index),
    .i_window       (i_cfg.acq_window),
    .i_result       (i_acq_result),
    .i_state        (state_r),
    .i_detect_start (detect_start),
    .i_detect_done  (detect_done),
    .i_handoff_start(handoff_start),
    .i_handoff_done (handoff_done),
    .i_gen_cmd      (o_gen_cmd),
    .i_gen_valid    (o_gen_cmd_valid),
    .i_gen_ready    (i_gen_cmd_ready),
    .i_finger_cmd   (o_finger_cmd),
    .i_finger_status(i_finger_status),
    .i_carrier_cmd  (o_carrier_cmd),
    .i_handoff_event(event_r.handoff)
);
