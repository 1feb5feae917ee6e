// Multipath channel

class tb_channel;
  localparam int SPAN = 8;
  localparam int STEPS = 256;

  tb_settings settings;
  tb_transmitter transmitter;
  tb_burst bursts[$];
  real pulse[];
  real chip_period;
  real delay[4];
  real delay_rate[4];
  real gain_re[4];
  real gain_im[4];
  real sigma;
  real cycles_per_sample;
  longint total_samples;
  int first_active = 0;

  function new(tb_settings settings, tb_transmitter transmitter);
    this.settings = settings;
    this.transmitter = transmitter;
    chip_period = settings.chip_samples();
    for (int p = 0; p < 4; p++) begin
      delay[p] = settings.delay_chips[p] * chip_period;
      delay_rate[p] = settings.drift_ppm[p] * 1.0e-6;
      gain_re[p] = settings.gain_re[p];
      gain_im[p] = settings.gain_im[p];
    end
    sigma = settings.noise ? settings.amplitude / $sqrt($pow(10.0, settings.snr_db / 10.0)) : 0.0;
    cycles_per_sample = settings.freq_bins / 2048.0;
    total_samples = settings.noise_samples;
    make_pulse();
  endfunction

  // Tabulate the root-raised-cosine pulse in chips, unit energy
  function void make_pulse();
    real beta = settings.rolloff;
    pulse = new[2 * SPAN * STEPS + 1];
    foreach (pulse[i]) begin
      real t = real'(i - SPAN * STEPS) / STEPS;
      if (i == SPAN * STEPS) pulse[i] = 1.0 + beta * (4.0 / PI - 1.0);
      else if (beta > 0.0 && magnitude(magnitude(t) - 1.0 / (4.0 * beta)) < 1.0e-9)
        pulse[i] = beta / $sqrt(
            2.0
        ) * ((1.0 + 2.0 / PI) * $sin(
            PI / (4.0 * beta)
        ) + (1.0 - 2.0 / PI) * $cos(
            PI / (4.0 * beta)
        ));
      else
        pulse[i] = ($sin(
            PI * t * (1.0 - beta)
        ) + 4.0 * beta * t * $cos(
            PI * t * (1.0 + beta)
        )) / (PI * t * (1.0 - (4.0 * beta * t) * (4.0 * beta * t)));
    end
  endfunction

  static function real magnitude(real x);
    return x < 0.0 ? -x : x;
  endfunction

  function real pulse_at(real t);
    real position = (t + SPAN) * STEPS;
    int  i = int'($floor(position));
    real fraction = position - i;
    if (i < 0 || i >= 2 * SPAN * STEPS) return 0.0;
    return pulse[i] + fraction * (pulse[i+1] - pulse[i]);
  endfunction

  // Place a burst after the previous one
  function void add(tb_burst burst, real gap_chips);
    if (bursts.size() == 0) burst.start = gap_chips * chip_period;
    else burst.start = bursts[$].start + (bursts[$].total_chips + gap_chips) * chip_period;
    bursts.push_back(burst);
    total_samples = longint'($ceil(burst.start + burst.total_chips * chip_period + max_delay() +
                                   2 * SPAN * chip_period)) + 256;
  endfunction

  function real max_delay();
    real longest = 0.0;
    for (int p = 0; p < settings.paths; p++) begin
      real reach = delay[p] + magnitude(
          delay_rate[p]
      ) * (bursts.size() > 0 ? bursts[$].start + 1.0e6 : 1.0e6);
      if (reach > longest) longest = reach;
    end
    return longest;
  endfunction

  // Sample time of the centre of data symbol 0's first chip on path p
  function real data_time(tb_burst burst, int p);
    real sent = burst.start + burst.data_chip() * chip_period;
    return sent + delay[p] + delay_rate[p] * sent;
  endfunction

  // First chip of a burst that no path carries
  function longint fade_chip(tb_burst burst);
    return burst.data_chip() + longint'(settings.fade_symbol) * burst.sf;
  endfunction

  // Sample at which the paths of burst b move, half way through its fade on path 0
  function real move_sample(int b);
    tb_burst burst = bursts[b];
    real middle = settings.fade_at[b] + (settings.fade_permanent(
        b
    ) ? 0 : settings.fade_for[b]) / 2.0;
    return burst.start + (burst.data_chip() + middle * burst.sf) * chip_period + delay[0];
  endfunction

  // Chips of a burst lost in the fade, and the chip from which the paths arrive later
  function bit fade_chips(tb_burst burst, output longint first, output longint last,
                          output real middle);
    first  = burst.data_chip() + longint'(settings.move_fade_symbol) * burst.sf;
    last   = first + longint'(settings.move_fade_symbols) * burst.sf;
    middle = 0.5 * real'(first + last);
    return settings.move_fade_symbol >= 0 && settings.move_fade_symbols > 0 &&
        settings.move_fade_symbol < burst.data_symbols;
  endfunction

  // Sample time just after the last data symbol of a burst on path p, including a fade's move
  function real end_time(tb_burst burst, int p);
    longint first, last;
    real middle;
    real ending = data_time(burst, p) + real'(burst.data_symbols) * burst.sf * chip_period;
    if (fade_chips(burst, first, last, middle)) ending += settings.move_fade_chips * chip_period;
    return ending;
  endfunction

  // Whether path p carries chip n of a burst, with its on and off symbols
  function bit on_air(tb_burst burst, int p, longint n);
    if (settings.on_at[p] >= 0 && n < burst.data_chip() + longint'(settings.on_at[p]) * burst.sf)
      return 1'b0;
    if (settings.off_at[p] >= 0 && n >= burst.data_chip() + longint'(settings.off_at[p]) * burst.sf)
      return 1'b0;
    return 1'b1;
  endfunction

  function real delay_at(int p, longint k);
    return delay[p] + delay_rate[p] * k;
  endfunction

  function real gaussian();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // Received sample k before quantization, in LSB
  function void sample (longint k, output real re, output real im);
    real sum_re = 0.0;
    real sum_im = 0.0;
    real scale = settings.amplitude / $sqrt(2.0);
    real angle;

    // Drop bursts that can no longer reach this sample
    while (first_active < bursts.size()
           && k > bursts[first_active].start + (bursts[first_active].total_chips + SPAN) * chip_period + max_delay()
           + (settings.move_fade_chips > 0.0 ? settings.move_fade_chips * chip_period : 0.0))
    first_active++;

    // Sum every path of every burst in reach
    for (int b = first_active; b < bursts.size(); b++) begin
      tb_burst burst = bursts[b];
      longint fade_first = -1;
      longint fade_end = -1;
      real moved = 0.0;
      longint move_first, move_last;
      real move_middle;
      bit  moving;
      if (k < burst.start - SPAN * chip_period) break;

      // Silence the faded chips and move the paths from the middle of the fade
      if (settings.faded(b)) begin
        fade_first = burst.data_chip() + longint'(settings.fade_at[b]) * burst.sf;
        fade_end = settings.fade_permanent(b) ? burst.total_chips :
            fade_first + longint'(settings.fade_for[b]) * burst.sf;
        if (k >= move_sample(b)) moved = settings.move_chips[b] * chip_period;
      end
      moving = fade_chips(burst, move_first, move_last, move_middle);
      for (int p = 0; p < settings.paths; p++) begin
        real u = (k - burst.start - delay_at(p, k) - moved) / chip_period;
        real acc_re = 0.0;
        real acc_im = 0.0;
        longint low, high;

        // Move the path in the middle of the fade, where no chip is sent
        if (moving && u >= move_middle) u -= settings.move_fade_chips;
        low  = longint'($ceil(u - SPAN));
        high = longint'($floor(u + SPAN));
        if (low < 0) low = 0;
        if (high > burst.total_chips - 1) high = burst.total_chips - 1;

        // Every path fades for good at the fade symbol
        if (settings.fade_symbol >= 0 && high >= fade_chip(burst)) high = fade_chip(burst) - 1;
        for (longint n = low; n <= high; n++) begin
          real chip_re, chip_im, weight;
          if (n >= fade_first && n < fade_end) continue;
          if (!on_air(burst, p, n)) continue;
          if (moving && n >= move_first && n < move_last) continue;
          transmitter.chip(burst, n, chip_re, chip_im);
          weight = pulse_at(u - n);
          acc_re += weight * chip_re;
          acc_im += weight * chip_im;
        end
        sum_re += gain_re[p] * acc_re - gain_im[p] * acc_im;
        sum_im += gain_re[p] * acc_im + gain_im[p] * acc_re;
      end
    end

    // Turn by the carrier offset and add noise
    angle = 2.0 * PI * cycles_per_sample * k + settings.phase;
    re = scale * (sum_re * $cos(angle) - sum_im * $sin(angle));
    im = scale * (sum_re * $sin(angle) + sum_im * $cos(angle));
    if (sigma > 0.0) begin
      re += sigma / $sqrt(2.0) * gaussian();
      im += sigma / $sqrt(2.0) * gaussian();
    end
  endfunction

  // Write the truth for the model
  function void write_truth(string path, tb_code code);
    int file = $fopen(path, "w");
    if (file == 0) begin
      tb_log::fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(
        file,
        "channel ppm %.3f carrier %.9e phase %.6f snr %.3f amplitude %.3f sigma %.6f rolloff %.3f span %0d",
        settings.ppm, cycles_per_sample, settings.phase, settings.snr_db, settings.amplitude,
        sigma, settings.rolloff, SPAN);
    for (int p = 0; p < settings.paths; p++)
    $fdisplay(
        file,
        "path %0d delay %.6f gain %.6f %.6f drift %.3f",
        p,
        delay[p],
        gain_re[p],
        gain_im[p],
        settings.drift_ppm[p]
    );
    if (settings.stored) begin
      $fwrite(file, "code stored %0d", code.period);
      for (int w = 0; w < (code.period + 31) / 32; w++) $fwrite(file, " %08h", code.word(w));
      $fwrite(file, "\n");
    end else
      $fdisplay(
          file,
          "code gold %0d %0h %0h %0h %0h %0d",
          settings.degree,
          settings.poly_a,
          settings.fill_a,
          settings.poly_b,
          settings.fill_b,
          code.period
      );
    foreach (bursts[b]) begin
      tb_burst burst = bursts[b];
      $fdisplay(
          file,
          "burst %0d start %.6f dqpsk %0d sf %0d lead %0d preamble %0d uw %0d data %0d chips %0d",
          b, burst.start, burst.dqpsk, burst.sf, burst.lead_chips, burst.preamble_symbols,
          burst.uw_length, burst.data_symbols, burst.total_chips);
      if (burst.code_start != 0) $fdisplay(file, "codestart %0d %0d", b, burst.code_start);
      $fwrite(file, "uwbits %0d ", b);
      foreach (burst.uw_bits[i]) $fwrite(file, "%0d", burst.uw_bits[i]);
      $fwrite(file, "\ndatabits %0d ", b);
      foreach (burst.data_bits[i]) $fwrite(file, "%0d", burst.data_bits[i]);
      $fwrite(file, "\n");
      for (int p = 0; p < settings.paths; p++)
      $fdisplay(file, "data0 %0d %0d %.6f", b, p, data_time(burst, p));
    end
    $fclose(file);
  endfunction
endclass
