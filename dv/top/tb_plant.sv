// Plant-only testbench

module tb_plant;
  import tb_top_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  tb_sample_if samples (
      .clk  (clk),
      .rst_n(rst_n)
  );
  tb_axis_if stream (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Pack a burst as the DUT should send it
  function automatic void send_burst(tb_scoreboard scoreboard, tb_channel channel, tb_code code,
                                     int b, int seq_number, int flip_bit, int stamp_error,
                                     int erased_symbol = -1);
    tb_burst burst = channel.bursts[b];
    int per_symbol = burst.data_bits.size() / burst.data_symbols;
    int values[$];
    stream_word_t word;
    foreach (burst.data_bits[i])
    if (i / per_symbol == erased_symbol) values.push_back(0);
    else values.push_back(burst.data_bits[i] ^ (i == flip_bit) ? -20 : 20);
    for (int first = 0; first < values.size(); first += KEEP_BITS) begin
      word.data = '0;
      word.keep = '0;
      word.last = 1'b0;
      word.user = 1'b0;
      for (int k = 0; k < KEEP_BITS && first + k < values.size(); k++) begin
        word.data[8*k+:8] = 8'(values[first+k]);
        word.keep[k] = 1'b1;
      end
      scoreboard.take(word);
    end
    for (int w = 0; w < REPORT_WORDS; w++) begin
      word.keep = '1;
      word.user = 1'b1;
      word.last = (w == REPORT_WORDS - 1);
      case (w)
        0: word.data = {12'h0, 4'b0001, 8'(TRUNC_NONE), 8'(REPORT_COMPLETE), 32'(seq_number)};
        1: word.data = {32'(erased_symbol >= 0), 32'(burst.data_symbols)};
        2: word.data = 64'(longint'(channel.data_time(burst, 0)) + stamp_error);
        3:
        word.data = {
          2'b00,
          6'd0,
          24'(burst.data_chip() % code.period),
          32'(longint'(channel.cycles_per_sample * 4294967296.0))
        };
        default: word.data = 64'h0;
      endcase
      scoreboard.take(word);
    end
  endfunction

  // Feed the scoreboard correct and broken streams
  task automatic scoreboard_self_test(tb_settings settings, tb_code code, tb_channel channel);
    tb_front_end front_end = new(samples, settings, channel);
    tb_axis_sink sink = new(stream, 100);
    tb_scoreboard scoreboard = new(settings, channel, front_end, sink, code);
    int caught_before;

    // Present every report after the data symbol 0 of the last burst, as the receiver would
    front_end.next_index = longint'(channel.data_time(channel.bursts[channel.bursts.size()-1], 0)) +
        1;
    // Accept an erased symbol after an entry to REACQ in the same burst
    scoreboard.watch_reacq(1'b1, 0);
    scoreboard.watch_reacq(1'b0, 0);
    send_burst(scoreboard, channel, code, 0, 0, -1, 0, 3);
    tb_log::check(scoreboard.complete == 1 && scoreboard.bit_errors == 0,
                  "a correct burst was not accepted");

    // Count an erased symbol apart from the wrong decisions
    tb_log::check(scoreboard.erasures == 1 && scoreboard.erased_bits == settings.bits_per_symbol(),
                  $sformatf(
                  "one erased symbol counted as %0d erasures and %0d erased bits",
                  scoreboard.erasures,
                  scoreboard.erased_bits
                  ));

    // Each broken stream must raise a failure
    tb_log::expecting = 1;
    caught_before = tb_log::caught;
    send_burst(scoreboard, channel, code, 1, 1, 5, 0);
    scoreboard.final_checks(0, 1, 0);
    tb_log::check(tb_log::caught > caught_before, "a flipped decision went unnoticed");
    caught_before = tb_log::caught;
    send_burst(scoreboard, channel, code, 1, 2, -1, 0);
    tb_log::check(tb_log::caught > caught_before, "a burst reported twice went unnoticed");
    caught_before = tb_log::caught;
    send_burst(scoreboard, channel, code, 2, 7, -1, 0);
    tb_log::check(tb_log::caught > caught_before, "a skipped sequence number went unnoticed");
    caught_before = tb_log::caught;
    send_burst(scoreboard, channel, code, 3, 8, -1, 3);
    tb_log::check(tb_log::caught > caught_before, "a time stamp 3 samples off went unnoticed");
    caught_before = tb_log::caught;
    send_burst(scoreboard, channel, code, 4, 9, -1, 0, 3);
    tb_log::check(tb_log::caught > caught_before,
                  "an erased symbol with no fade and no entry to REACQ went unnoticed");
    caught_before = tb_log::caught;
    scoreboard.final_checks(0, channel.bursts.size(), 0);
    tb_log::expecting = 0;
    tb_log::note($sformatf("scoreboard self-test: %0d planted faults caught", tb_log::caught));
  endtask

  initial begin
    tb_settings settings = new();
    tb_code code = new();
    tb_transmitter transmitter;
    tb_channel channel;

    settings.read_plusargs();
    void'($urandom(settings.seed));
    settings.show();
    if (settings.stored) code.make_stored(settings.period);
    else
      code.make_gold(settings.degree, settings.poly_a, settings.fill_a, settings.poly_b,
                     settings.fill_b, settings.period);
    transmitter = new(settings, code);
    channel = new(settings, transmitter);

    // Lay out the bursts and write the truth
    for (int b = 0; b < settings.bursts; b++)
    channel.add(transmitter.make(b, settings.data_symbols),
                b == 0 ? settings.first_gap_chips : settings.gap_chips);
    channel.total_samples += 512;
    channel.write_truth({settings.dir, "chan_truth.txt"}, code);
    tb_log::note($sformatf(
                 "%0d bursts over %0d samples", channel.bursts.size(), channel.total_samples));

    if (settings.test == "scoreboard") scoreboard_self_test(settings, code, channel);
    else generate_samples(settings, channel);
    tb_log::verdict();
    $finish;
  end

  // Generate, quantize and write every sample
  task automatic generate_samples(tb_settings settings, tb_channel channel);
    longint clipped = 0;
    int file;
    real gap_power = 0.0;
    real burst_power = 0.0;
    longint gap_count = 0;
    longint burst_count = 0;
    real expected;

    file = $fopen({settings.dir, "chan_samples.txt"}, "w");
    tb_log::check(file != 0, "cannot write chan_samples.txt");
    for (longint k = 0; k < channel.total_samples; k++) begin
      real re, im;
      int sample_i, sample_q;
      channel.sample(k, re, im);
      sample_i = tb_front_end::quantize(re, clipped);
      sample_q = tb_front_end::quantize(im, clipped);
      $fdisplay(file, "%0d %0d %0d", k, sample_i, sample_q);

      // Measure the noise before the first burst and the power inside the bursts
      if (k < channel.bursts[0].start - 20 * channel.chip_period) begin
        gap_power += re * re + im * im;
        gap_count++;
      end else if (k > channel.bursts[0].start + 20 * channel.chip_period
                   && k < channel.bursts[0].start + (channel.bursts[0].total_chips - 20) * channel.chip_period) begin
        burst_power += re * re + im * im;
        burst_count++;
      end
      if (k % 100000 == 0 && k > 0)
        tb_log::note($sformatf("sample %0d of %0d", k, channel.total_samples));
    end
    $fclose(file);

    // Check the noise power and the signal power against the settings
    tb_log::check(clipped == 0, $sformatf("%0d rails clipped at 12 bits", clipped));
    tb_log::check(gap_count > 200, "too few noise samples caught_before the first burst");
    gap_power /= gap_count;
    burst_power /= burst_count;
    expected = channel.sigma * channel.sigma;
    tb_log::note($sformatf("noise power %.1f, expected %.1f", gap_power, expected));
    tb_log::check(gap_power > 0.8 * expected && gap_power < 1.2 * expected, $sformatf(
                  "noise power %.1f against %.1f", gap_power, expected));
    for (int p = 0; p < settings.paths; p++)
      expected += settings.amplitude * settings.amplitude / 2.0 * (settings.gain_re[p] ** 2 + settings.gain_im[p] ** 2);
    tb_log::note($sformatf("burst power %.1f, expected %.1f", burst_power, expected));
    tb_log::check(burst_power > 0.9 * expected && burst_power < 1.1 * expected, $sformatf(
                  "burst power %.1f against %.1f", burst_power, expected));
  endtask
endmodule
