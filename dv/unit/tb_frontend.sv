// Frontend unit testbench

module tb_frontend;
  import snf_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int TABLE_SIZE = 257;
  localparam int LATENCY = 18;
  localparam real STEPS_DB[2] = '{-12.0, 2.0};
  localparam int RECOMMENDED_COEF[RRC_COEFS] = '{
      51,
      -64,
      4,
      61,
      -96,
      45,
      123,
      -190,
      33,
      157,
      -417,
      419,
      935,
      -2213,
      -1387,
      9952,
      17942
  };

  // Bit-exact model of the documented arithmetic
  class frontend_model;
    int              dc_shift;
    int              agc_shift;
    int              agc_target;
    int              coef            [ RRC_COEFS];
    longint          mean            [         2];
    int              position;
    longint          gain_active;
    longint          gain_next;
    longint          gain_prev;
    bit              hold_next;
    bit              block_ready;
    longint          acc;
    longint          block_sum;
    longint          power;
    longint unsigned theta;
    int              line            [         2] [RRC_TAPS];
    int              sine            [TABLE_SIZE];
    int              agc_saturations;
    int              rrc_saturations;

    function new();
      for (int k = 0; k < TABLE_SIZE; k++) begin
        sine[k] = int'($floor(32767.0 * $sin(real'(k) * 3.14159265358979323846 / 512.0) + 0.5));
      end
      reset();
    endfunction

    function void reset();
      mean = '{0, 0};
      position = 0;
      gain_active = longint'(1) << 20;
      gain_next = longint'(1) << 20;
      gain_prev = longint'(1) << 20;
      hold_next = 0;
      block_ready = 0;
      acc = 0;
      block_sum = 0;
      power = 0;
      theta = 0;
      for (int rail = 0; rail < 2; rail++) begin
        for (int tap = 0; tap < RRC_TAPS; tap++) line[rail][tap] = 0;
      end
    endfunction

    function void configure(cfg_t cfg);
      dc_shift   = int'(cfg.dc_shift);
      agc_shift  = int'(cfg.agc_shift);
      agc_target = int'(cfg.agc_target);
      for (int k = 0; k < RRC_COEFS; k++) begin
        coef[k] = int'($signed(cfg.rrc_coef[k*COEF_W+:COEF_W]));
      end
    endfunction

    function int clamp(longint value, inout bit hit);
      if (value > 2047) begin
        hit = 1;
        return 2047;
      end
      if (value < -2048) begin
        hit = 1;
        return -2048;
      end
      return int'(value);
    endfunction

    // DC high-pass of one rail
    function int dc(int rail, int x);
      longint rounded = (mean[rail] + 32768) >>> 16;
      mean[rail] = mean[rail] - (mean[rail] >>> dc_shift) + (longint'(x) <<< (16 - dc_shift));
      return x - int'(rounded);
    endfunction

    function longint gain_update(longint base, longint sum);
      longint error = (longint'(agc_target) <<< 8) - (sum >>> 4);
      int     target_log = 0;
      longint relative;
      longint step;
      longint gain;
      longint target = longint'(agc_target);

      // Halve or double the gain of the measured block when both levels are over 6 dB off
      if ((sum >>> 4) > (target <<< 10) && power > (target <<< 18)) begin
        gain = gain_prev >>> 1;
        return (gain < (longint'(1) << 16)) ? longint'(1) << 16 : gain;
      end
      if ((sum >>> 4) < (target <<< 6) && power < (target <<< 14)) begin
        gain = gain_prev <<< 1;
        return (gain > (longint'(1) << 24) - 1) ? (longint'(1) << 24) - 1 : gain;
      end
      for (int b = 1; b < 16; b++) if (agc_target[b]) target_log = b;
      relative = (error <<< 5) >>> target_log;
      if (relative > 8192) relative = 8192;
      if (relative < -8192) relative = -8192;
      step = ((base >>> 8) * relative) >>> (6 + agc_shift);
      gain = base + step;
      if (gain < (longint'(1) << 16)) gain = longint'(1) << 16;
      if (gain > (longint'(1) << 24) - 1) gain = (longint'(1) << 24) - 1;
      return gain;
    endfunction

    // Process one input sample; returns the output sample that it produces
    function sample_t process(sample_t x, logic [31:0] freq, bit freeze, bit tracking,
                              output bit gain_changed, output bit power_changed);
      int      y           [2];
      int      z           [2];
      int      u           [2];
      int      result      [2];
      int      top;
      int      step_index;
      int      quadrant;
      int      offset;
      int      sin_value;
      int      cos_value;
      longint  old_power;
      longint  old_gain;
      bit      agc_hit = 0;
      bit      rrc_hit = 0;
      sample_t out;

      y[0] = dc(0, int'(x.re));
      y[1] = dc(1, int'(x.im));

      // AGC
      old_gain = gain_active >>> 8;
      if (position == 0) gain_prev = gain_active;
      if (position == 0 && !freeze && !(tracking && hold_next)) gain_active = gain_next;
      gain_changed = (gain_active >>> 8) != old_gain;
      for (int rail = 0; rail < 2; rail++) begin
        z[rail] = clamp((longint'(y[rail]) * (gain_active >>> 8) + 2048) >>> 12, agc_hit);
      end
      if (agc_hit) agc_saturations++;
      if (position == 8 && !freeze && block_ready) begin
        gain_next = gain_update(gain_active, block_sum);
        hold_next = power >= (longint'(agc_target) <<< 15) && power <= (longint'(agc_target) <<< 17);
      end
      acc += longint'(z[0]) * z[0] + longint'(z[1]) * z[1];
      power_changed = 0;
      if (position == 15) begin
        block_sum = acc;
        acc = 0;
        block_ready = 1;
        old_power = power;
        power = (power - (power >> agc_shift) + ((block_sum <<< 4) >> agc_shift)) & 64'hFFFF_FFFF;
        power_changed = power != old_power;
      end
      position = (position + 1) % 16;

      // NCO and de-rotation
      top = int'(theta >> 21);
      step_index = ((top >> 1) + (top & 1)) & 1023;
      theta = (theta + freq) & 64'hFFFF_FFFF;
      quadrant = step_index >> 8;
      offset = step_index & 255;
      case (quadrant)
        0: begin
          sin_value = sine[offset];
          cos_value = sine[256-offset];
        end
        1: begin
          sin_value = sine[256-offset];
          cos_value = -sine[offset];
        end
        2: begin
          sin_value = -sine[offset];
          cos_value = -sine[256-offset];
        end
        default: begin
          sin_value = -sine[256-offset];
          cos_value = sine[offset];
        end
      endcase
      u[0] = int'((longint'(z[0]) * cos_value + longint'(z[1]) * sin_value + 16384) >>> 15);
      u[1] = int'((longint'(z[1]) * cos_value - longint'(z[0]) * sin_value + 16384) >>> 15);

      // RRC
      for (int rail = 0; rail < 2; rail++) begin
        longint total = 0;
        for (int tap = RRC_TAPS - 1; tap > 0; tap--) line[rail][tap] = line[rail][tap-1];
        line[rail][0] = u[rail];
        for (int k = 0; k < RRC_COEFS - 1; k++) begin
          total += (longint'(coef[k]) * (line[rail][k] + line[rail][RRC_TAPS-1-k])) >>> 3;
        end
        total += (longint'(coef[RRC_COEFS-1]) * line[rail][RRC_DELAY]) >>> 3;
        result[rail] = clamp((total + 2048) >>> 12, rrc_hit);
      end
      if (rrc_hit) rrc_saturations++;
      out.re = SAMPLE_W'(result[0]);
      out.im = SAMPLE_W'(result[1]);
      return out;
    endfunction
  endclass

  // DUT
  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  in_valid;
  sample_t               in_sample;
  cfg_t                  cfg;
  ctrl_t                 ctrl;
  logic                  tracking;
  logic    [ FREQ_W-1:0] freq;
  logic                  out_valid;
  sample_t               out_sample;
  logic    [INDEX_W-1:0] out_index;
  logic    [ GAIN_W-1:0] agc_gain;
  logic    [POWER_W-1:0] agc_power;

  snf_frontend u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (in_valid),
      .i_sample  (in_sample),
      .i_cfg     (cfg),
      .i_ctrl    (ctrl),
      .i_tracking(tracking),
      .i_freq    (freq),
      .o_valid   (out_valid),
      .o_sample  (out_sample),
      .o_index   (out_index),
      .o_agc_gain(agc_gain),
      .o_power   (agc_power)
  );

  always #1 clk = ~clk;

  // Scoreboard
  frontend_model               model = new();
  sample_t                     expected_q     [$];
  int                          gain_q         [$];
  longint                      power_q        [$];
  longint                      expected_index;
  longint                      out_count;
  int                          checks;
  int                          errors;
  longint                      cycle;
  int                          agc_sat_seen;
  int                          rrc_sat_seen;
  logic          [ GAIN_W-1:0] last_gain;
  logic          [POWER_W-1:0] last_power;
  bit                          track_status;
  sample_t                     expected;
  longint                      input_cycle_q  [$];
  logic                        tracking_next;
  logic                        freeze_next;
  logic          [ FREQ_W-1:0] freq_next;
  string                       test_name;

  // Recent outputs for the signal checks, by index
  sample_t                     out_log        [longint];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cycle, what);
  endtask

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
    if (rst_n) begin
      if (u_dut.agc_valid && u_dut.agc_saturated) agc_sat_seen++;
      if (u_dut.rrc_valid && u_dut.rrc_saturated) rrc_sat_seen++;
      if (out_valid) begin
        checks++;
        if (expected_q.size() == 0) begin
          fail("output with no sample expected");
        end else begin
          expected = expected_q.pop_front();
          if (cycle - input_cycle_q.pop_front() != LATENCY) fail("latency is not 18 cycles");
          if (out_sample !== expected || out_index !== INDEX_W'(expected_index)) begin
            fail($sformatf(
                 "output %0d (%0d, %0d), expected %0d (%0d, %0d)",
                 out_index,
                 int'(out_sample.re),
                 int'(out_sample.im),
                 expected_index,
                 int'(expected.re),
                 int'(expected.im)
                 ));
          end
        end
        out_log[expected_index] = out_sample;
        expected_index++;
        out_count++;
      end
      if (track_status && agc_gain !== last_gain) begin
        checks++;
        if (gain_q.size() == 0) fail($sformatf("gain changed to %0d unexpectedly", agc_gain));
        else if (int'(agc_gain) != gain_q[0])
          fail($sformatf("gain %0d, expected %0d", agc_gain, gain_q[0]));
        if (gain_q.size() != 0) void'(gain_q.pop_front());
      end
      if (track_status && agc_power !== last_power) begin
        checks++;
        if (power_q.size() == 0) fail($sformatf("power changed to %0d unexpectedly", agc_power));
        else if (longint'(agc_power) != power_q[0]) begin
          fail($sformatf("power %0d, expected %0d", agc_power, power_q[0]));
        end
        if (power_q.size() != 0) void'(power_q.pop_front());
      end
      track_status = 1;
    end else begin
      track_status = 0;
    end
    last_gain  = agc_gain;
    last_power = agc_power;
  end

  // Drive one cycle, with or without a sample
  task automatic drive(bit valid, int re, int im);
    @(negedge clk);
    tracking = tracking_next;
    ctrl.agc_freeze = freeze_next;
    freq = freq_next;
    in_valid = valid;
    in_sample.re = SAMPLE_W'(re);
    in_sample.im = SAMPLE_W'(im);
    if (valid && rst_n) begin
      bit gain_changed;
      bit power_changed;
      input_cycle_q.push_back(cycle + 1);
      expected_q.push_back(
          model.process(in_sample, freq, ctrl.agc_freeze, tracking, gain_changed, power_changed));
      if (gain_changed) gain_q.push_back(int'(model.gain_active >>> 8));
      if (power_changed) power_q.push_back(model.power);
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) drive(0, 0, 0);
  endtask

  // Wait for the pipeline to drain
  task automatic drain();
    int guard = 0;
    idle(4);
    while (expected_q.size() != 0 && guard < 200) begin
      idle(1);
      guard++;
    end
    check(expected_q.size() == 0, "pipeline drained");
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    expected_q.delete();
    input_cycle_q.delete();
    gain_q.delete();
    power_q.delete();
    model.reset();
    model.configure(cfg);
    expected_index = 0;
    out_log.delete();
    rst_n = 1'b1;
  endtask

  // Zero-mean noise, about Gaussian, with the given rms
  function automatic int noise(real rms);
    real total = 0.0;
    for (int i = 0; i < 12; i++) total += real'($urandom_range(0, 65535)) / 65536.0;
    return int'((total - 6.0) * rms);
  endfunction

  function automatic int clip12(int value);
    if (value > 2047) return 2047;
    if (value < -2048) return -2048;
    return value;
  endfunction

  function automatic real db(real ratio);
    return 10.0 * $log10(ratio);
  endfunction

  function automatic void set_coefs(int values[RRC_COEFS]);
    for (int k = 0; k < RRC_COEFS; k++) cfg.rrc_coef[k*COEF_W+:COEF_W] = COEF_W'(values[k]);
  endfunction

  function automatic void default_cfg();
    cfg = '0;
    cfg.dc_shift = 4'd10;
    cfg.agc_shift = 4'd4;
    cfg.agc_target = 16'd256;
    set_coefs(RECOMMENDED_COEF);
    ctrl = '0;
    tracking = 1'b0;
    freq = '0;
    tracking_next = 1'b0;
    freeze_next = 1'b0;
    freq_next = '0;
  endfunction

  // Mean of one rail over outputs [first, last]
  function automatic real output_mean(longint first, longint last, bit imag);
    real total = 0.0;
    for (longint n = first; n <= last; n++)
    total += imag ? real'(out_log[n].im) : real'(out_log[n].re);
    return total / real'(last - first + 1);
  endfunction

  // Tests
  task automatic test_dc();
    real tau;
    real expected_re;
    real got_re;
    real got_im;
    cfg.dc_shift = 4'd8;
    freeze_next  = 1'b1;
    apply_reset(4);
    tau = 256.0;
    $display("dc: offset (400, -300), time constant %0.0f samples", tau);
    for (int n = 0; n < 4096; n++) drive(1, 400 + noise(8.0), -300 + noise(8.0));
    drain();
    // Output n is centred on input n - 16
    for (int t = 1; t <= 3; t++) begin
      longint centre = longint'(t * 256) + RRC_DELAY;
      expected_re = 400.0 * $exp(-real'(t));
      got_re = output_mean(centre - 8, centre + 8, 0);
      got_im = output_mean(centre - 8, centre + 8, 1);
      $display("dc: after %0d time constants re %0.1f (ideal %0.1f), im %0.1f", t, got_re,
               expected_re, got_im);
      check(got_re > expected_re - 12.0 && got_re < expected_re + 12.0,
            "re decays with the time constant");
      check(got_im < -0.75 * expected_re + 12.0 && got_im > -0.75 * expected_re - 12.0,
            "im decays with the time constant");
    end
    got_re = output_mean(3000, 4000, 0);
    got_im = output_mean(3000, 4000, 1);
    $display("dc: residual after 12 time constants (%0.2f, %0.2f)", got_re, got_im);
    check(got_re > -1.0 && got_re < 1.0 && got_im > -1.0 && got_im < 1.0, "offset removed");
  endtask

  real power_total;
  real gain_total;
  int  level_reads;

  // Run noise and average o_power and o_agc_gain over the last 2048 samples
  task automatic run_agc(real rms, int samples);
    power_total = 0.0;
    gain_total  = 0.0;
    level_reads = 0;
    for (int n = 0; n < samples; n++) begin
      drive(1, clip12(noise(rms)), clip12(noise(rms)));
      if (n >= samples - 2048 && n % 16 == 0) begin
        power_total += real'(agc_power) / 256.0;
        gain_total += real'(agc_gain) / 4096.0;
        level_reads++;
      end
    end
  endtask

  task automatic check_agc_level(string label, real input_rms);
    real target = real'(cfg.agc_target) * 256.0;
    real level = db(power_total / real'(level_reads) / target);
    real gain = gain_total / real'(level_reads);
    real ideal = $sqrt(target / (2.0 * input_rms * input_rms));
    $display("%s: power %0.2f dB from target, gain %0.4f (ideal %0.4f)", label, level, gain, ideal);
    check(level > -0.5 && level < 0.5, {label, ": power within 0.5 dB of the target"});
    check(db(gain / ideal) > -0.5 && db(gain / ideal) < 0.5, {
          label, ": gain within 0.25 dB of ideal"});
  endtask

  task automatic test_agc(bit above);
    real rms_target = $sqrt(real'(cfg.agc_target) * 256.0 / 2.0);
    real rms = above ? rms_target * $sqrt(10.0) : rms_target / $sqrt(10.0);
    apply_reset(4);
    $display("agc: input %0.1f rms per rail, 10 dB %s the target", rms, above ? "above" : "below");
    run_agc(rms, 1600);
    $display("agc: gain %0d after 1600 samples", agc_gain);
    run_agc(rms, 4800);
    check_agc_level("agc", rms);
  endtask

  // Fastest legal loop: shift 2 with a target just below a power of two
  task automatic test_agc_fastest();
    real rms_target;
    real amplitude;
    real turns;
    real low;
    real high;
    real ripple;
    cfg.agc_shift = 4'd2;
    cfg.agc_target = 16'd4095;
    rms_target = $sqrt(real'(cfg.agc_target) * 256.0 / 2.0);
    apply_reset(4);
    foreach (STEPS_DB[step]) begin
      amplitude = rms_target * $sqrt(2.0) * $pow(10.0, STEPS_DB[step] / 20.0);
      turns = 0.0;
      low = 1.0e9;
      high = 0.0;
      power_total = 0.0;
      gain_total = 0.0;
      level_reads = 0;
      $display("agc_fastest: shift 2, target 4095, tone %0.1f dB from the target", STEPS_DB[step]);
      for (int n = 0; n < 4000; n++) begin
        turns += 0.0123;
        drive(1, clip12(int'(amplitude * $cos(2.0 * 3.14159265358979 * turns))), clip12(
              int'(amplitude * $sin(2.0 * 3.14159265358979 * turns))));
        if (n >= 4000 - 1024) begin
          if (real'(agc_gain) < low) low = real'(agc_gain);
          if (real'(agc_gain) > high) high = real'(agc_gain);
          if (n % 16 == 0) begin
            power_total += real'(agc_power) / 256.0;
            gain_total += real'(agc_gain) / 4096.0;
            level_reads++;
          end
        end
      end
      ripple = db(high / low);
      $display("agc_fastest: gain %0.0f to %0.0f over the last 1,024 samples (%0.3f dB)", low,
               high, ripple);
      check(ripple < 0.05, "gain settles without oscillation at shift 2");
      check_agc_level("agc_fastest", amplitude / $sqrt(2.0));
    end
  endtask

  task automatic test_freeze();
    real rms_target = $sqrt(real'(cfg.agc_target) * 256.0 / 2.0);
    logic [GAIN_W-1:0] held;
    int changes;
    apply_reset(4);
    run_agc(rms_target, 3000);
    check_agc_level("freeze: settled", rms_target);

    // Track a burst 2 dB above the target, inside the band, so the gain holds
    tracking_next = 1'b1;
    idle(8);
    held = agc_gain;
    changes = 0;
    for (int n = 0; n < 3000; n++) begin
      if ($urandom_range(0, 3) == 0) idle(1);
      drive(1, clip12(noise(rms_target * $pow(10.0, 0.1))), clip12(
            noise(rms_target * $pow(10.0, 0.1))));
      checks++;
      if (agc_gain !== held) changes++;
    end
    $display("freeze: gain held at %0d while tracking 2 dB over, %0d changes", held, changes);
    check(changes == 0, "gain frozen while tracking inside the band");

    // Step up by 10 dB while tracking, so the gain follows until the power is back in the band
    held = agc_gain;
    changes = 0;
    for (int n = 0; n < 5000; n++) begin
      if ($urandom_range(0, 3) == 0) idle(1);
      drive(1, clip12(noise(rms_target * $sqrt(10.0))), clip12(noise(rms_target * $sqrt(10.0))));
      if (n == 3999) held = agc_gain;
      if (n >= 4000 && agc_gain !== held) changes++;
    end
    drain();
    $display("freeze: gain %0d after 4000 samples 10 dB over while tracking, %0d changes after",
             held, changes);
    check(held != 0 && agc_gain < 16'(4096 * 2 / 3), "gain follows a 10 dB step while tracking");
    check(changes == 0, "gain holds once the power is back in the band");
    run_agc(rms_target * $sqrt(10.0), 2048);
    check_agc_level("freeze: tracking 10 dB over", rms_target * $sqrt(10.0));
    tracking_next = 1'b0;
    run_agc(rms_target * $sqrt(10.0), 5000);
    drain();
    check_agc_level("freeze: released", rms_target * $sqrt(10.0));

    // Freeze with ctrl.agc_freeze and step back down
    freeze_next = 1'b1;
    idle(8);
    held = agc_gain;
    changes = 0;
    for (int n = 0; n < 3000; n++) begin
      drive(1, clip12(noise(rms_target)), clip12(noise(rms_target)));
      checks++;
      if (agc_gain !== held) changes++;
    end
    $display("freeze: gain held at %0d by agc_freeze, %0d changes", held, changes);
    check(changes == 0, "gain frozen by agc_freeze");
    freeze_next = 1'b0;
    run_agc(rms_target, 5000);
    drain();
    check_agc_level("freeze: released again", rms_target);
  endtask

  task automatic test_derotate();
    int tone_bins[2] = '{3, -5};
    for (int pass = 0; pass < 2; pass++) begin
      logic [31:0] word = 32'(tone_bins[pass] * 2 ** 21 + 12345);
      real turns = 0.0;
      real mean_re;
      real mean_im;
      real magnitude;
      real rotation;
      real cross_re = 0.0;
      real cross_im = 0.0;
      longint first;
      freeze_next = 1'b1;
      cfg.dc_shift = 4'd12;
      freq_next = word;
      apply_reset(4);
      first = 200;
      $display("derotate: tone at bin %0d plus 12345 (word %h), NCO on the same word",
               tone_bins[pass], word);
      for (int n = 0; n < 2200; n++) begin
        real phase = 2.0 * 3.14159265358979323846 * real'((longint'(word) * n) % (longint'(1) << 32)) / 4294967296.0;
        drive(1, int'($floor(1000.0 * $cos(phase) + 0.5)), int'($floor(1000.0 * $sin(phase) + 0.5
              )));
      end
      drain();
      for (longint n = first + 1; n < 2200; n++) begin
        cross_re += real'(out_log[n].re) * out_log[n-1].re + real'(out_log[n].im) * out_log[n-1].im;
        cross_im += real'(out_log[n].im) * out_log[n-1].re - real'(out_log[n].re) * out_log[n-1].im;
      end
      rotation  = $atan2(cross_im, cross_re) / (2.0 * 3.14159265358979323846);
      mean_re   = output_mean(first, 2199, 0);
      mean_im   = output_mean(first, 2199, 1);
      magnitude = $sqrt(mean_re * mean_re + mean_im * mean_im);
      $display(
          "derotate: output (%0.1f, %0.1f), |%0.1f|, residual rotation %0.3g cycles/sample (input %0.3g)",
          mean_re, mean_im, magnitude, rotation, real'(tone_bins[pass]) / 2048.0);
      check(rotation > -1.0e-5 && rotation < 1.0e-5, "output tone at 0 Hz");
      check(magnitude > 980.0 && magnitude < 1020.0, "tone amplitude kept");
    end
  endtask

  task automatic test_rrc_impulse();
    int values[RRC_COEFS];
    int positions[6] = '{100, 160, 220, 280, 340, 400};
    for (int k = 0; k < RRC_COEFS; k++) values[k] = 16 * ($signed($urandom_range(0, 4094)) - 2047);
    set_coefs(values);
    cfg.dc_shift = 4'd15;
    freeze_next  = 1'b1;
    apply_reset(4);
    $display("rrc: impulses of -2048 through random coefficients (multiples of 16)");
    for (int n = 0; n < 480; n++) begin
      bit hit = 0;
      foreach (positions[p]) if (n == positions[p]) hit = 1;
      drive(1, hit ? -2048 : 0, hit ? -2048 : 0);
    end
    drain();
    foreach (positions[p]) begin
      for (int tap = 0; tap < RRC_TAPS; tap++) begin
        int k = (tap < RRC_COEFS) ? tap : RRC_TAPS - 1 - tap;
        sample_t got = out_log[positions[p]+tap];
        check(
            int'(got.re) == -values[k] / 16 && int'(got.im) == -values[k] / 16, $sformatf(
            "impulse %0d tap %0d: (%0d, %0d), expected %0d", p, tap, got.re, got.im, -values[k] / 16
            ));
      end
    end

    // Recommended set: unity DC gain
    set_coefs(RECOMMENDED_COEF);
    apply_reset(4);
    for (int n = 0; n < 300; n++) drive(1, 1000, -1000);
    drain();
    $display("rrc: recommended set, step of 1000 settles at (%0d, %0d)", out_log[299].re,
             out_log[299].im);
    check(
        out_log[299].re > 985 && out_log[299].re < 1001 && out_log[299].im < -985 && out_log[299].im > -1001,
        "recommended set has unity DC gain");
  endtask

  task automatic randomize_cfg();
    int values[RRC_COEFS];
    cfg.dc_shift   = 4'($urandom_range(3, 12));
    cfg.agc_shift  = 4'($urandom_range(2, 6));
    cfg.agc_target = 16'($urandom_range(64, 2048));
    for (int k = 0; k < RRC_COEFS; k++) values[k] = $signed($urandom_range(0, 65535)) - 32768;
    values[RRC_COEFS-1] = $urandom_range(8000, 32767);
    for (int k = 0; k < RRC_COEFS - 1; k++) values[k] = values[k] / 8;
    set_coefs(values);
    freq_next = $urandom();
  endtask

  task automatic random_traffic(int samples, real rms, int gap_percent);
    for (int n = 0; n < samples; n++) begin
      while ($urandom_range(
          0, 99
      ) < gap_percent) begin
        if ($urandom_range(0, 200) == 0) idle($urandom_range(10, 40));
        else idle(1);
      end
      if ($urandom_range(0, 500) == 0) tracking_next = ~tracking_next;
      if ($urandom_range(0, 2000) == 0) freq_next = $urandom();
      drive(1, clip12(noise(rms) + 300), clip12(noise(rms) - 150));
    end
  endtask

  task automatic test_gaps();
    randomize_cfg();
    apply_reset(4);
    $display("gaps: dc_shift %0d agc_shift %0d target %0d freq %h", cfg.dc_shift, cfg.agc_shift,
             cfg.agc_target, freq_next);
    random_traffic(6000, 300.0, 40);
    drain();
    check(out_count >= 6000, "every sample came out");
  endtask

  task automatic test_reset();
    longint outputs_before;
    randomize_cfg();
    apply_reset(4);
    random_traffic(3000, 250.0, 20);
    $display("reset: %0d outputs before the reset, index %0d", out_count, out_index);
    // Reset while samples are in flight and keep offering samples during it
    @(negedge clk);
    rst_n = 1'b0;
    for (int n = 0; n < 5; n++) begin
      @(negedge clk);
      in_valid = 1'b1;
      in_sample.re = SAMPLE_W'(noise(200.0));
    end
    in_valid = 1'b0;
    outputs_before = out_count;
    expected_q.delete();
    input_cycle_q.delete();
    gain_q.delete();
    power_q.delete();
    randomize_cfg();
    model.reset();
    model.configure(cfg);
    expected_index = 0;
    out_log.delete();
    @(negedge clk);
    check(out_index == '0 && agc_gain == 16'd4096 && agc_power == '0, "reset values");
    rst_n = 1'b1;
    random_traffic(3000, 250.0, 20);
    drain();
    $display("reset: %0d outputs after the reset, index %0d", out_count - outputs_before,
             out_index);
    check(out_index == INDEX_W'(3000), "index restarted from 0");
  endtask

  task automatic test_saturate();
    int values[RRC_COEFS];
    for (int k = 0; k < RRC_COEFS; k++) values[k] = 6000;
    set_coefs(values);
    cfg.dc_shift   = 4'd3;
    cfg.agc_target = 16'd4096;
    apply_reset(4);
    $display("saturate: steps of +-2000 with fast DC removal, DC gain 6 in the filter");
    for (int n = 0; n < 2000; n++)
      drive(1, ((n / 64) % 2 != 0) ? 2000 : -2000, ((n / 48) % 2 != 0) ? -2000 : 2000);
    random_traffic(2000, 900.0, 10);
    drain();
    $display("saturate: %0d AGC and %0d filter saturations", agc_sat_seen, rrc_sat_seen);
    check(agc_sat_seen > 0 && agc_sat_seen == model.agc_saturations,
          "AGC saturation seen and modelled");
    check(rrc_sat_seen > 0 && rrc_sat_seen == model.rrc_saturations,
          "filter saturation seen and modelled");
  endtask

  initial begin
    int seed;
    seed = 0;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "gaps";
    $display("tb_frontend: test %s, seed %0d", test_name, seed);
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_sample = '0;
    default_cfg();
    model.configure(cfg);
    repeat (4) @(negedge clk);

    case (test_name)
      "dc": test_dc();
      "agc_down": test_agc(1);
      "agc_up": test_agc(0);
      "freeze": test_freeze();
      "agc_fastest": test_agc_fastest();
      "derotate": test_derotate();
      "rrc_impulse": test_rrc_impulse();
      "gaps": test_gaps();
      "reset": test_reset();
      "saturate": test_saturate();
      default: fail({"unknown test ", test_name});
    endcase
    drain();

    $display("tb_frontend: %0d outputs, %0d checks, %0d errors", out_count, checks, errors);
    if (errors == 0 && checks > 0 && out_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
