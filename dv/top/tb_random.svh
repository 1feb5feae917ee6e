// Random configuration draw

class tb_random;
  localparam int MAX_BURSTS = 4;
  localparam real MISS_TAIL = 1.0e-5;
  localparam real UW_RISK = 1.0e-4;
  localparam real ACQ_LOSS_DB = 1.0;
  localparam real BER_LOSS_DB = 1.5;
  localparam real WORST_TIMING_CHIPS = 0.25;
  localparam int MAX_DWELLS = 8;
  localparam real HANDOFF_BINS = 0.5;
  localparam int PULL_IN_STEPS_MAX = 3;

  tb_settings settings;
  bit whole_symbols = 0;

  // Cycle budget of one seed, about 25 s of simulation
  longint budget_cycles = 300000;
  longint budget_samples;

  // Level thresholds of the gamma rule for independent dwells, behind the operating point only
  int gamma_thresh[8];

  // Operating point and drawn SNR
  real acq_point_db;
  real ber_point_db;
  real point_db;
  real margin_db;
  real effective_db;
  real interference;
  real bit_error_rate;
  real burst_pd;
  real uw_risk;

  // Burst plan
  int bursts;
  int data_first;
  int data_later;
  int extra_preamble_chips;
  int gaps[MAX_BURSTS];
  int update_burst = -1;
  int reset_burst = -1;
  bit reset_in_data = 1;
  int abort_burst = -1;
  int decoy_burst = -1;
  int stall_burst = -1;
  longint stall_cycles = 0;
  int merge_path = -1;
  bit short_corner = 0;
  int uw_distance;
  int allowed_errors;
  int allowed_misses;
  int allowed_false_alarms;
  string sf_kind;
  string code_kind;
  string preamble_kind;
  string drawn_preamble_kind;
  int drawn_preamble_chips;

  // Primitive polynomial pairs in the POLY convention of the register map, degree 4 to 24
  static
  int
  poly_pairs[25][2] = '{
      '{0, 0},
      '{0, 0},
      '{0, 0},
      '{0, 0},
      '{'h003, 'h009},
      '{'h005, 'h01D},
      '{'h003, 'h027},
      '{'h009, 'h00F},
      '{'h01D, 'h069},
      '{'h011, 'h059},
      '{'h009, 'h34D},
      '{'h005, 'h0A9},
      '{'h053, 'h069},
      '{'h01B, 'h027},
      '{'h02B, 'h443},
      '{'h003, 'h011},
      '{'h02D, 'h1651},
      '{'h009, 'h00F},
      '{'h081, 'h027},
      '{'h027, 'h053},
      '{'h009, 'h053},
      '{'h005, 'h065},
      '{'h003, 'h039},
      '{'h021, 'h03F},
      '{'h087, 'h01B}
  };

  function new(tb_settings settings);
    this.settings = settings;
    void'($value$plusargs("budget=%d", budget_cycles));
    void'($value$plusargs("whole_symbols=%d", whole_symbols));
  endfunction

  // Uniform integer in [low, high]
  static function int pick(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  static function real uniform(real low, real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  static function bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Log-uniform integer in [low, high]
  static function int pick_log(int low, int high);
    real value;
    if (high <= low) return low;
    value = $exp(uniform($ln(real'(low)), $ln(real'(high) + 1.0)));
    if (value > high) return high;
    return int'($floor(value));
  endfunction

  static function int gcd(int a, int b);
    while (b != 0) begin
      int t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  static function real db(real ratio);
    return 10.0 * $log10(ratio);
  endfunction

  static function real from_db(real value);
    return $pow(10.0, value / 10.0);
  endfunction

  // Natural log of n!
  static function real log_factorial(int n);
    real sum = 0.0;
    for (int i = 2; i <= n; i++) sum += $ln(real'(i));
    return sum;
  endfunction

  // exp(-z) I0(z)
  static function real scaled_bessel0(real z);
    real term = 1.0;
    real sum = 1.0;
    if (z >= 20.0)
      return (1.0 + 1.0 / (8.0 * z) + 9.0 / (128.0 * z * z) + 225.0 / (3072.0 * z * z * z)) / $sqrt(
          2.0 * PI * z
      );
    for (int k = 1; k < 200; k++) begin
      term = term * (z / 2.0) * (z / 2.0) / (real'(k) * real'(k));
      sum += term;
      if (term < 1.0e-17 * sum) break;
    end
    return sum * $exp(-z);
  endfunction

  // Marcum Q1(a, b) by Simpson's rule over the Rician density
  static function real marcum_q1(real a, real b);
    int  steps = 2000;
    real span = 14.0 + a;
    real h = span / steps;
    real sum = 0.0;
    for (int i = 0; i <= steps; i++) begin
      real x = b + i * h;
      real f = x * $exp(-(x - a) * (x - a) / 2.0) * scaled_bessel0(a * x);
      real w = (i == 0 || i == steps) ? 1.0 : ((i % 2) ? 4.0 : 2.0);
      sum += w * f;
    end
    return sum * h / 3.0;
  endfunction

  // Ideal differential detection, DBPSK or Gray DQPSK
  static function real ideal_ber(real ebn0_db, bit dqpsk);
    real g = from_db(ebn0_db);
    real a, b, value;
    if (!dqpsk) return 0.5 * $exp(-g);
    a = $sqrt(2.0 * g * (1.0 - 1.0 / $sqrt(2.0)));
    b = $sqrt(2.0 * g * (1.0 + 1.0 / $sqrt(2.0)));
    value = marcum_q1(a, b) - 0.5 * scaled_bessel0(a * b) * $exp(-(a - b) * (a - b) / 2.0);
    return value < 0.0 ? 0.0 : value;
  endfunction

  static function real ebn0_for_ber(real target, bit dqpsk);
    real low = -5.0;
    real high = 20.0;
    repeat (50) begin
      real middle = 0.5 * (low + high);
      if (ideal_ber(middle, dqpsk) > target) low = middle;
      else high = middle;
    end
    return 0.5 * (low + high);
  endfunction

  // Raised-cosine chip correlation at an offset of tau chips
  static function real chip_correlation(real tau, real beta);
    real x = 2.0 * beta * tau;
    real sinc = (tau == 0.0) ? 1.0 : $sin(PI * tau) / (PI * tau);
    if ((x * x - 1.0) * (x * x - 1.0) < 1.0e-12) return PI / 4.0 * sinc;
    return sinc * $cos(PI * beta * tau) / (1.0 - x * x);
  endfunction

  // Matched-filter and FFT gain for an offset of freq bins seen in bin k
  static function real coherent_gain(real freq, int bin, int segments);
    int  length = 64 * segments;
    real sum_re = 0.0;
    real sum_im = 0.0;
    for (int n = 0; n < length; n++) begin
      real angle = 2.0 * PI * (freq * n / 1024.0 - real'(bin) * (n / 64) / 16.0);
      sum_re += $cos(angle);
      sum_im += $sin(angle);
    end
    return $sqrt(sum_re * sum_re + sum_im * sum_im) / length;
  endfunction

  // Survival of the noncentral chi-square with 2K degrees of freedom, as a Poisson mixture
  static function real ncx2_sf(real x, int dwells, real noncentrality);
    real mean = noncentrality / 2.0;
    real y = x / 2.0;
    real centre = 2.0 * dwells + noncentrality;
    real spread = $sqrt(4.0 * dwells + 4.0 * noncentrality);
    real log_weight = -mean;
    real log_term;
    real tail = 0.0;
    real sum = 0.0;
    int low, high;
    if (centre - x > 12.0 * spread) return 1.0;
    if (x - centre > 40.0 * spread) return 0.0;
    low = int'($floor(mean - 12.0 * $sqrt(mean + 1.0))) - 10;
    if (low < 0) low = 0;
    high = int'($ceil(mean + 12.0 * $sqrt(mean + 1.0))) + 10;

    // Start from the Poisson weight of the first term and the central tail below it
    for (int j = 1; j <= low; j++) log_weight += $ln(mean) - $ln(real'(j));
    log_term = -y;
    for (int i = 0; i < dwells + low; i++) begin
      if (i > 0) log_term += $ln(y) - $ln(real'(i));
      tail += $exp(log_term);
    end

    // Walk the mixture, one more term of the tail per step
    for (int j = low; j <= high; j++) begin
      int i = dwells + j;
      if (mean > 0.0 || j == 0) sum += $exp(log_weight) * (tail > 1.0 ? 1.0 : tail);
      log_term = (i == 0) ? -y : log_term + $ln(y) - $ln(real'(i));
      tail += $exp(log_term);
      if (mean > 0.0) log_weight += $ln(mean) - $ln(real'(j + 1));
    end
    return sum > 1.0 ? 1.0 : sum;
  endfunction

  // Noise correlation of two dwells of a round, the share of the M chips that both see
  // Dwell d+1 starts N samples after dwell d with its reference N/2 chips on, so wherever
  // their spans overlap the same sample meets the same chip.
  function real dwell_overlap(int distance);
    real share = 1.0 - real'(distance) * real'(settings.window / 2) / (64.0 * settings.segments);
    return share > 0.0 ? share : 0.0;
  endfunction

  // Eigenvalues of the dwells' correlation matrix, by cyclic Jacobi rotations
  function void dwell_weights(int dwells, output real weight[MAX_DWELLS]);
    real a[MAX_DWELLS][MAX_DWELLS];
    for (int i = 0; i < dwells; i++)
    for (int j = 0; j < dwells; j++) a[i][j] = dwell_overlap(i > j ? i - j : j - i);
    repeat (60) begin
      for (int p = 0; p < dwells - 1; p++)
      for (int q = p + 1; q < dwells; q++) begin
        real theta, t, c, z;
        if (a[p][q] * a[p][q] < 1.0e-30) continue;
        theta = (a[q][q] - a[p][p]) / (2.0 * a[p][q]);
        t = 1.0 / ((theta < 0.0 ? -theta : theta) + $sqrt(theta * theta + 1.0));
        if (theta < 0.0) t = -t;
        c = 1.0 / $sqrt(t * t + 1.0);
        z = t * c;
        for (int k = 0; k < dwells; k++) begin
          real kp = a[k][p];
          real kq = a[k][q];
          a[k][p] = c * kp - z * kq;
          a[k][q] = z * kp + c * kq;
        end
        for (int k = 0; k < dwells; k++) begin
          real pk = a[p][k];
          real qk = a[q][k];
          a[p][k] = c * pk - z * qk;
          a[q][k] = z * pk + c * qk;
        end
      end
    end
    for (int i = 0; i < MAX_DWELLS; i++) weight[i] = i < dwells ? a[i][i] : 0.0;
  endfunction

  // Probability that a noise cell of K dwells sharing samples reaches t times its mean
  // The cell is a sum of independent exponentials weighted by the eigenvalues, whose tail is
  // taken by partial fractions. Dwells that share no sample keep the gamma rule.
  function real overlap_pfa(int dwells, real t);
    real weight[MAX_DWELLS];
    real total = 0.0;
    real sum = 0.0;
    if (dwells < 2 || dwell_overlap(1) == 0.0) return tb_settings::cell_pfa(dwells, t);
    dwell_weights(dwells, weight);
    for (int i = 0; i < dwells; i++) sum += weight[i];
    for (int i = 0; i < dwells; i++) begin
      real term = $exp(-t * sum / weight[i]);
      for (int j = 0; j < dwells; j++) begin
        real gap = weight[i] - weight[j];
        if (j == i) continue;
        if (gap * gap < 1.0e-12)
          tb_log::fail($sformatf("dwell weights %f and %f too close", weight[i], weight[j]));
        term *= weight[i] / gap;
      end
      total += term;
    end
    return total < 0.0 ? 0.0 : (total > 1.0 ? 1.0 : total);
  endfunction

  // Threshold over the mean cell in 8.8 for pfa per cell, with the dwells' overlap
  function int overlap_threshold(int dwells, real pfa);
    real low = 0.0;
    real high = 255.0;
    int  value;
    repeat (60) begin
      real middle = 0.5 * (low + high);
      if (overlap_pfa(dwells, middle) > pfa) low = middle;
      else high = middle;
    end
    value = int'($floor(256.0 * 0.5 * (low + high) + 0.5));
    return value > 'hFFFF ? 'hFFFF : value;
  endfunction

  // Probability that the true cell passes every level
  // With written = 0 the dwells count as independent at the gamma thresholds, which places the
  // operating point as it was placed before the overlap was modelled, so that every seed keeps
  // its draw. With written = 1 each level takes its written threshold, and where its dwells
  // overlap the cell is bounded from below by their phase-aligned sum over K (Cauchy-Schwarz).
  // With written = 1 a verify level also meets its cell as far off as the chip-rate offset has
  // moved the path since level 1, because the random test leaves SLIP at 0 and a level measures
  // the offsets of the round that found the candidate (Code-rate slip in the acquisition guide).
  function real acquisition_pd(real chip_snr_db, bit written = 1);
    real amplitude;
    real noncentrality;
    real pd = 1.0;
    int  bin = int'($floor(settings.freq_bins + 0.5));
    real turn = 2.0 * PI * (settings.freq_bins - bin) * (settings.window / 2) / 1024.0;
    real rate = (settings.ppm < 0.0 ? -settings.ppm : settings.ppm) * 1.0e-6;
    int  elapsed = 0;
    amplitude = chip_correlation(WORST_TIMING_CHIPS, settings.rolloff) *
        coherent_gain(settings.freq_bins, bin, settings.segments);
    noncentrality = 2.0 * from_db(chip_snr_db) * 64.0 * settings.segments * amplitude * amplitude;
    for (int l = 0; l < settings.levels; l++) begin
      int  dwells = settings.dwells[l];
      real t = real'(written ? settings.thresh[l] : gamma_thresh[l]) / 256.0;

      // Move the cell by the drift from level 1 to the end of this level
      // Level 2 starts one dwell after the round that found the candidate, and the later levels
      // follow it back to back.
      if (written && l > 0) begin
        real drift;
        elapsed += (l == 1 ? 1 : 0) + dwells;
        drift = rate * elapsed * (settings.window / 2);
        amplitude = chip_correlation(WORST_TIMING_CHIPS + drift, settings.rolloff) *
            coherent_gain(settings.freq_bins, bin, settings.segments);
        noncentrality = 2.0 * from_db(chip_snr_db) * 64.0 * settings.segments * amplitude *
            amplitude;
      end
      if (written && dwells > 1 && dwell_overlap(1) > 0.0) begin
        real spread = 0.0;
        for (int d = 0; d < dwells; d++)
        for (int e = 0; e < dwells; e++)
        spread += dwell_overlap(d > e ? d - e : e - d) * $cos((d - e) * turn);
        pd *= ncx2_sf(
            2.0 * dwells * dwells * t / spread, 1, dwells * dwells * noncentrality / spread
        );
      end else begin
        pd *= ncx2_sf(2.0 * dwells * t, dwells, dwells * noncentrality);
      end
    end
    return pd;
  endfunction

  // Chip SNR at which the model for independent dwells reaches Pd 0.9
  function real acquisition_point();
    real low = -40.0;
    real high = 30.0;
    repeat (30) begin
      real middle = 0.5 * (low + high);
      if (acquisition_pd(middle, 0) < 0.9) low = middle;
      else high = middle;
    end
    return 0.5 * (low + high);
  endfunction

  // Eb/N0 is Ec/N0 times SF over the bits per symbol
  function real chip_to_ebn0(real chip_db);
    return chip_db + db(real'(settings.sf) / settings.bits_per_symbol());
  endfunction

  // Binomial tail P(X >= k) for n trials
  static function real binomial_tail(int n, int k, real p);
    real sum = 0.0;
    if (k <= 0) return 1.0;
    if (k > n) return 0.0;
    if (p <= 0.0) return 0.0;
    for (int i = k; i <= n; i++)
    sum += $exp(
        log_factorial(
            n
        ) - log_factorial(
            i
        ) - log_factorial(
            n - i
        ) + i * $ln(
            p
        ) + (n - i) * $ln(
            1.0 - p
        )
    );
    return sum;
  endfunction

  // Smallest count whose Poisson tail above it is under the bound
  // The terms are formed as logarithms, because exp(-mean) is zero in a real beyond a mean of
  // about 745, and the sum would then never reach the bound.
  static function int poisson_allowance(real mean, real bound);
    real log_term = -mean;
    real below = $exp(log_term);
    int  k = 0;
    if (mean <= 0.0) return 0;
    while (1.0 - below > bound) begin
      k++;
      if (k > 10 * int'(mean) + 1000)
        $fatal(1, "poisson_allowance: no count found for mean %g", mean);
      log_term += $ln(mean / k);
      below += $exp(log_term);
    end
    return k;
  endfunction

  // Smallest count whose binomial tail above it is under the bound
  static function int binomial_allowance(int n, real p, real bound);
    for (int k = 0; k <= n; k++) if (binomial_tail(n, k + 1, p) <= bound) return k;
    return n;
  endfunction

  // Distance of the unique word to every window of preamble zeros and its own first bits
  function int uw_window_distance(int shift_bits);
    int n = settings.uw_bits();
    int distance = 0;
    for (int t = 0; t < n; t++)
    if (t < n - shift_bits) distance += settings.uw_pattern[t];
    else distance += (settings.uw_pattern[t-(n-shift_bits)] != settings.uw_pattern[t]);
    return distance;
  endfunction

  // False matches over the preamble and misses of the true word, per burst
  function real uw_error_risk(real p);
    int  n = settings.uw_bits();
    int  e = settings.uw_max_err;
    int  step = settings.bits_per_symbol();
    real risk = binomial_tail(n, e + 1, p);
    for (int k = 0; k < n; k += step) begin
      int  d = uw_window_distance(k);
      real windows = (k == 0) ? 16.0 * (settings.preamble_symbols + 1) : 16.0;
      risk += windows * binomial_tail(d, d - e, p);
    end
    return risk;
  endfunction

  function int smallest_uw_distance();
    int best = 1 << 30;
    for (int k = 0; k < settings.uw_bits(); k += settings.bits_per_symbol()) begin
      int d = uw_window_distance(k);
      if (d < best) best = d;
    end
    return best;
  endfunction

  // Unique word: length, pattern and allowed errors whose risk stays under UW_RISK
  function bit draw_uw(int longest);
    int length_cap = longest < 64 ? longest : 64;
    if (length_cap < 1) length_cap = 1;
    repeat (60) begin
      int bits;
      settings.uw_length = chance(70) ? pick(16 / settings.bits_per_symbol(), 32) : pick(1, 64);
      if (settings.uw_length > length_cap) settings.uw_length = pick(1, length_cap);
      bits = settings.uw_bits();
      settings.uw_pattern = '0;
      for (int i = 0; i < bits; i++) settings.uw_pattern[i] = $urandom & 1;
      uw_distance = smallest_uw_distance();
      if (uw_distance < 1) continue;
      settings.uw_max_err = pick(0, (uw_distance - 1) / 2);
      while (settings.uw_max_err > 0 && uw_error_risk(
          bit_error_rate
      ) > UW_RISK)
      settings.uw_max_err--;
      uw_risk = uw_error_risk(bit_error_rate);
      if (uw_risk <= UW_RISK) return 1;
    end
    return 0;
  endfunction

  // Modulation, SF and spreading code
  function void draw_format();
    int roll = pick(0, 99);
    settings.dqpsk = chance(60);
    if (roll < 10) begin
      sf_kind = "4";
      settings.sf = 4;
    end else if (roll < 40) begin
      sf_kind = "power of two";
      settings.sf = 1 << pick(3, 8);
    end else if (roll < 65) begin
      sf_kind = "not a power of two";
      settings.sf = pick(5, 300);
    end else if (roll < 82) begin
      sf_kind = "257 to 4096";
      settings.sf = pick_log(257, 4096);
    end else if (roll < 95) begin
      sf_kind = "4097 to 65535";
      settings.sf = pick_log(4097, 65535);
    end else begin
      sf_kind = "65536";
      settings.sf = 65536;
    end

    // Draw a Gold pair of some degree, or a stored code
    roll = pick(0, 99);
    settings.stored = roll >= 70;
    if (!settings.stored) begin
      int full;
      settings.degree = chance(55) ? pick(4, 10) : pick(11, 24);
      full = (1 << settings.degree) - 1;
      settings.poly_a = poly_pairs[settings.degree][0];
      settings.poly_b = poly_pairs[settings.degree][1];
      if (chance(50)) begin
        int swap = settings.poly_a;
        settings.poly_a = settings.poly_b;
        settings.poly_b = swap;
      end
      settings.fill_a = pick(1, full);
      settings.fill_b = pick(1, full);

      // Set bits above the degree now and then, which the generators ignore
      if (chance(10)) begin
        settings.fill_a |= int'($urandom & 32'h00FF_FFFF) & ~full;
        settings.poly_b |= int'($urandom & 32'h00FF_FFFF) & ~full;
      end
      roll = pick(0, 99);
      if (roll < 70) settings.period = full;
      else if (roll < 90) settings.period = pick_log(8, full);
      else settings.period = pick(8, full);
      if (settings.period < 8) settings.period = 8;
      if (settings.period > 24'hFF_FFFF) settings.period = 24'hFF_FFFF;
      code_kind = settings.period > 64 * 16 ? "Gold, long period" : "Gold, short period";
    end else begin
      settings.period = chance(20) ? 4096 : pick_log(8, 4096);
      code_kind = settings.period > 64 * 16 ? "stored, long period" : "stored, short period";
    end
  endfunction

  // Search, verification and loop settings
  function void draw_acquisition();
    settings.segments = chance(70) ? 16 : pick(2, 16);
    settings.window = chance(70) ? 256 : 8 * pick(8, 256);

    // Cover a short code's period in every window, as the legality rules require
    if (settings.period + 1 < 64 * settings.segments && settings.window < 2 * settings.period)
      settings.window = 8 * ((2 * settings.period + 7) / 8);

    settings.triggered = settings.period > 4096 ? chance(70) : chance(10);
    settings.levels = chance(60) ? 1 : (chance(75) ? pick(2, 3) : pick(4, 8));

    // Set triggered draws back to L = 1
    // The draw that once kept a quarter of them is still taken, so every other seed keeps its
    // settings.
    if (settings.triggered && settings.levels > 1) begin
      void'(chance(75));
      settings.levels = 1;
    end
    for (int l = 0; l < 8; l++) settings.dwells[l] = 1;
    for (int l = 0; l < settings.levels; l++)
    settings.dwells[l] = chance(70) ? 1 : pick(2, l == 0 ? 4 : 3);

    // Keep one dwell per level with a fixed reference unless N/2 is a multiple of P
    if (settings.triggered && (settings.window / 2) % settings.period != 0)
      for (int l = 0; l < 8; l++) settings.dwells[l] = 1;

    // Take the short-preamble corner of the interface specification now and then
    short_corner = chance(4);
    if (short_corner) begin
      settings.segments = 2;
      settings.window = 64;
      settings.levels = 1;
      settings.dwells[0] = 1;
      settings.triggered = 0;
      settings.stored = 0;
      settings.degree = 5;
      settings.poly_a = poly_pairs[5][0];
      settings.poly_b = poly_pairs[5][1];
      settings.fill_a = pick(1, 31);
      settings.fill_b = pick(1, 31);
      settings.period = 31;
      settings.fll_dumps = 2;
      settings.dump_chips = 16;
      code_kind = "Gold, short period";
    end else begin
      settings.fll_dumps  = chance(70) ? 16 : pick(4, 32);
      settings.dump_chips = chance(70) ? 64 : pick(16, 256);
    end
    settings.dot_disc = chance(20);
    settings.el_offset = chance(80) ? 32 : pick(8, 32);

    // Keep false hand-offs rare, because each holds the channel for a unique-word timeout
    // Back-to-back dwells share M - N/2 chips of samples, so the threshold counts their overlap.
    settings.pfa = 1.0e-10;
    for (int l = 0; l < 8; l++) begin
      gamma_thresh[l] = tb_settings::threshold_register(settings.dwells[l], settings.pfa);
      settings.thresh[l] = overlap_threshold(settings.dwells[l], settings.pfa);
    end
  endfunction

  // Chip-rate and carrier offsets, paths and sample rate
  function void draw_channel();
    int roll = pick(0, 99);
    settings.ppm = chance(25) ? (chance(50) ? 200.0 : -200.0) : uniform(-200.0, 200.0);
    if (roll < 25) settings.freq_bins = real'(pick(-8, 6)) + 0.5;
    else if (roll < 55) settings.freq_bins = uniform(-0.5, 0.5);
    else settings.freq_bins = uniform(-8.0, 7.0);
    settings.phase = uniform(0.0, 2.0 * PI);
    settings.rate = chance(30) ? 1.0 : (chance(50) ? 0.5 : uniform(0.25, 1.0));

    // Place the main path, then weaker paths within the path-search window
    roll = pick(0, 99);
    settings.paths = roll < 50 ? 1 : (roll < 75 ? 2 : (roll < 90 ? 3 : 4));
    settings.delay_chips[0] = uniform(0.0, 2.0);
    settings.drift_ppm = '{0.0, 0.0, 0.0, 0.0};
    settings.gain_re[0] = 1.0;
    settings.gain_im[0] = 0.0;
    for (int p = 1; p < settings.paths; p++) begin
      real gain = uniform(0.2, 0.7);
      real angle = uniform(0.0, 2.0 * PI);
      settings.delay_chips[p] = settings.delay_chips[0] + uniform(1.5, 30.0);
      settings.gain_re[p] = gain * $cos(angle);
      settings.gain_im[p] = gain * $sin(angle);
    end

    // Let path 1 drift across the main path, so that it merges and splits
    merge_path = -1;
    if (settings.paths >= 2 && chance(35)) begin
      merge_path = 1;
      settings.delay_chips[1] = settings.delay_chips[0] + uniform(1.5, 3.0);
      settings.gain_re[1] = uniform(0.3, 0.6);
      settings.gain_im[1] = 0.0;
    end
  endfunction

  // Operating point: the model's Pd 0.9 plus the allowed 1 dB, or BER 1e-3 plus 1.5 dB
  function void draw_snr();
    real target;
    real noise_share;
    acq_point_db = acquisition_point() + ACQ_LOSS_DB;
    ber_point_db = ebn0_for_ber(1.0e-3, settings.dqpsk) -
        db(real'(settings.sf) / settings.bits_per_symbol()) + BER_LOSS_DB;
    point_db = acq_point_db > ber_point_db ? acq_point_db : ber_point_db;
    margin_db = chance(15) ? uniform(0.0, 2.0) : uniform(2.0, 8.0);
    set_snr();
  endfunction

  // Split the effective SNR into noise and the other paths
  function void set_snr();
    real target = from_db(point_db + margin_db);
    real noise_share;
    interference = 0.0;
    for (int p = 1; p < settings.paths; p++)
    interference += settings.gain_re[p] ** 2 + settings.gain_im[p] ** 2;
    if (interference > 0.5 / target) begin
      real scale = $sqrt(0.5 / target / interference);
      for (int p = 1; p < settings.paths; p++) begin
        settings.gain_re[p] *= scale;
        settings.gain_im[p] *= scale;
      end
      interference = 0.5 / target;
    end
    noise_share = 1.0 / target - interference;
    settings.snr_db = db(1.0 / noise_share);
    effective_db = point_db + margin_db;
    bit_error_rate = ideal_ber(chip_to_ebn0(effective_db - BER_LOSS_DB), settings.dqpsk);
    burst_pd = acquisition_pd(effective_db - ACQ_LOSS_DB);
  endfunction

  // Preamble from the formula's length upward
  function void draw_preamble();
    int roll = pick(0, 99);
    if (roll < 8) begin
      preamble_kind = "formula";
      extra_preamble_chips = 0;
    end else if (roll < 25) begin
      preamble_kind = "formula plus up to 64 chips";
      extra_preamble_chips = pick(1, 64);
    end else begin
      preamble_kind = "formula plus margin";
      extra_preamble_chips = pick(128, 2048);
    end
    drawn_preamble_kind = preamble_kind;
    split_preamble();
  endfunction

  // Lay the formula's length and the drawn extra out as lead chips and whole symbols
  function void split_preamble();
    int total = settings.formula_chips() + extra_preamble_chips;
    preamble_kind = drawn_preamble_kind;
    settings.lead_chips = total % settings.sf;
    settings.preamble_symbols = total / settings.sf;

    // Move the lead chips into one more symbol when +whole_symbols=1 narrows a case down
    if (whole_symbols && settings.lead_chips > 0) begin
      settings.lead_chips = 0;
      settings.preamble_symbols++;
    end

    // Keep one whole symbol ahead of the unique word as its phase reference
    if (settings.preamble_symbols == 0) begin
      settings.lead_chips = 0;
      settings.preamble_symbols = 1;
      preamble_kind = "one symbol, longer than the formula";
    end
  endfunction

  function longint burst_chips(int data);
    return longint'(settings.preamble_chips()) + longint'(settings.uw_length + data) * settings.sf;
  endfunction

  // Whole draw; false when the seed's configuration does not fit the budget
  function bit draw_once();
    longint budget_chips;
    longint fixed;
    longint spare;
    int longest_uw;
    int most_data;
    int guard;
    draw_format();
    draw_acquisition();
    draw_channel();

    // Run long symbols at the full sample rate, with a larger budget at SF 65,536
    if (settings.sf >= 16384) settings.rate = 1.0;
    budget_samples = longint'(budget_cycles * settings.rate);
    if (settings.sf == 65536) budget_samples = budget_samples * 3 / 2;
    budget_chips = budget_samples / 2;
    draw_snr();
    draw_preamble();
    if (longint'(settings.preamble_chips()) > budget_chips * 2 / 3) return 0;

    // Unique word within half of what the preamble and one data symbol leave, at a risk under UW_RISK
    longest_uw = int'((budget_chips - settings.preamble_chips() - 2048 - settings.sf) / settings.sf);
    if (longest_uw > 2) longest_uw /= 2;
    if (longest_uw < 1) return 0;
    repeat (12) begin
      if (draw_uw(longest_uw)) break;
      margin_db += 1.0;
      set_snr();
    end
    if (uw_risk > UW_RISK) return 0;

    // Fit the bursts and data lengths into the budget
    guard = random_guard_chips();
    settings.first_gap_chips = pick(256, 2048);
    bursts = chance(15) ? 1 : pick(2, MAX_BURSTS);
    forever begin
      fixed = settings.first_gap_chips + bursts * (burst_chips(0) + guard + 2048);
      spare = budget_chips - fixed;
      most_data = spare > 0 ? int'(spare / bursts / settings.sf) : 0;
      if (most_data >= 1 || bursts == 1) break;
      bursts--;
    end
    if (most_data < 1) return 0;
    if (most_data > 4000) most_data = 4000;
    data_first = draw_data(most_data);
    data_later = draw_data(most_data);
    for (int b = 0; b < MAX_BURSTS; b++)
    gaps[b] = (b == 0) ? settings.first_gap_chips : guard + (chance(25) ? 0 : pick(1, 2048));
    return 1;
  endfunction

  // Data length: a few symbols, log-uniform, or most of what the budget leaves
  function int draw_data(int most);
    int roll = pick(0, 99);
    if (roll < 15) return pick(1, most < 3 ? most : 3);
    if (roll < 55) return pick_log(1, most);
    return pick(most / 4 > 1 ? most / 4 : 1, most);
  endfunction

  // Guard of the interface specification for the longest path delay over the seed
  function int random_guard_chips();
    real longest = 0.0;
    for (int p = 0; p < settings.paths; p++) begin
      real reach = settings.delay_chips[p] + (settings.drift_ppm[p] < 0.0 ? -settings.drift_ppm[p]
          : settings.drift_ppm[p]) * 1.0e-6 * budget_samples / 2.0;
      if (reach > longest) longest = reach;
    end
    return int'($ceil((GUARD_SAMPLES + GUARD_CYCLES * settings.rate) / 2.0 + longest)) + 2;
  endfunction

  // Events during the traffic
  function void draw_events();
    int roll;
    update_burst = -1;
    reset_burst  = -1;
    abort_burst  = -1;
    decoy_burst  = -1;
    stall_burst  = -1;
    if (bursts >= 2 && chance(35)) update_burst = pick(0, bursts - 2);
    // Draw a reset only at the full sample rate, which puts a sample in its first cycle
    if (bursts >= 2 && settings.rate >= 1.0 && chance(40)) begin
      reset_burst   = pick(0, bursts - 2);
      reset_in_data = chance(70);
    end
    if (bursts >= 2 && chance(20)) begin
      abort_burst = pick(0, bursts - 2);
      if (abort_burst == update_burst || abort_burst == reset_burst) abort_burst = -1;
    end

    // Cut a burst only where the hand-offs on its rest cannot match the unique word
    if (reset_burst >= 0 && reset_in_data && cut_match_risk(reset_burst) >= UW_RISK)
      reset_in_data = 0;
    if (abort_burst >= 0 && cut_match_risk(abort_burst) >= UW_RISK) abort_burst = -1;

    // Invert the unique word of a decoy burst, which then ends without a match
    if (bursts >= 2 && longint'(settings.uw_timeout) * settings.sf < 20000 && decoy_risk() < UW_RISK
        && chance(
            30
        )) begin
      decoy_burst = pick(1, bursts - 1);
      if (decoy_burst == update_burst || decoy_burst == reset_burst || decoy_burst == abort_burst
          || decoy_burst - 1 == update_burst)
        decoy_burst = -1;
    end

    // Draw random backpressure, now and then a long stall
    roll = pick(0, 99);
    settings.ready_percent = roll < 40 ? 100 : pick(20, 99);
    if (reset_burst < 0 && chance(30)) begin
      stall_burst  = pick(0, bursts - 1);
      stall_cycles = chance(40) ? pick(2000, 20000) : pick(20000, 300000);
    end

    set_merge_drift();
  endfunction

  // Let a merging path drift twice its start distance over the seed
  function void set_merge_drift();
    real distance;
    real span = 0.0;
    if (merge_path <= 0) return;
    distance = (settings.delay_chips[1] - settings.delay_chips[0]) * 2.0;
    for (int b = 0; b < bursts; b++) span += gaps[b] + burst_chips(data_of(b));
    settings.drift_ppm[1] = -2.0 * distance / (2.0 * span) * 1.0e6;
  endfunction

  // Matches of the unique word in random symbols over one timeout, on any of the 16 hypotheses
  function real noise_match_risk();
    int  n = settings.uw_bits();
    real close = 0.0;
    for (int i = 0; i <= settings.uw_max_err; i++)
    close += $exp(log_factorial(n) - log_factorial(i) - log_factorial(n - i));
    return 16.0 * settings.uw_timeout * close / $pow(2.0, n);
  endfunction

  // Matches of the true word inside a decoy's inverted word or the noise after it
  function real decoy_risk();
    int  n = settings.uw_bits();
    int  e = settings.uw_max_err;
    real risk = noise_match_risk();
    for (int k = 0; k <= n; k += settings.bits_per_symbol()) begin
      int d = 0;
      for (int t = 0; t < n; t++)
      if (t < n - k) d += settings.uw_pattern[t];
      else d += (!settings.uw_pattern[t-(n-k)] != settings.uw_pattern[t]);
      risk += 16.0 * binomial_tail(d, d - e, bit_error_rate);
    end
    return risk;
  endfunction

  // Preamble length promises the N = 64 corner only at one sample per cycle or one every other
  // cycle, up to SF 16 and at a high chip SNR, which top_preamble_256 and its rate-1 twin give as
  // 12 dB
  function bit short_corner_unpromised();
    return short_corner && !((settings.rate == 0.5 || settings.rate == 1.0) && settings.sf <= 16 &&
                             effective_db >= 12.0);
  endfunction

  // Hand-offs a burst whose unique word is not found can take, one per timeout after the first
  function int uncaught_handoffs(int burst);
    return 1 + (settings.uw_length + data_of(burst)) / settings.uw_timeout;
  endfunction

  // Chips after a burst cut by a reset or abort before the next burst may start, because a
  // hand-off on the rest of the cut burst, which carries the same code, holds the channel for up
  // to a unique-word timeout
  function int cut_cost_chips();
    return settings.formula_chips() + settings.uw_timeout * settings.sf;
  endfunction

  // Hand-offs the rest of a burst cut halfway through its data can take, one per timeout
  function int cut_handoffs(int burst);
    return 1 + data_of(burst) / (2 * settings.uw_timeout);
  endfunction

  function real cut_match_risk(int burst);
    return cut_handoffs(burst) * noise_match_risk();
  endfunction

  function int data_of(int burst);
    if (burst == decoy_burst) return 1;
    return (update_burst >= 0 && burst > update_burst) ? data_later : data_first;
  endfunction

  // Residual carrier turn per symbol that the unique word tolerates
  function real pull_in_limit_cycles();
    return settings.dqpsk ? 1.0 / 32.0 : 1.0 / 16.0;
  endfunction

  // Worst residual per symbol after the pull-in: the mean error from a hand-off error of half a
  // bin plus three standard deviations of the noise, on the loop of the carrier unit guide
  function real pull_in_residual_cycles(int dump_chips, int k1, int k2, int steps, int dumps,
                                        real chip_snr_db);
    int  c = $clog2(dump_chips);
    real gain = real'(dump_chips) / real'(longint'(1) << c);
    real a = k1 == 0 ? 0.0 : gain / real'(longint'(1) << k1);
    real b = k2 == 0 ? 0.0 : gain / real'(longint'(1) << k2);
    real g = a + b;
    real loop[4][4];
    real weight[4];
    real mean[4];
    real next_mean[4];
    real cov[4][4];
    real next_cov[4][4];
    real noise_var;
    real sum_chips;
    int  stage = 0;
    int  part = 0;
    int  updates = 0;
    bit  reference = 0;

    // State: error, error of the reference sum, rate, phase noise of the reference sum
    mean = '{HANDOFF_BINS, HANDOFF_BINS, 0.0, 0.0};
    foreach (cov[i, j]) cov[i][j] = 0.0;
    for (int d = 0; d < dumps; d++) begin
      part++;
      if (part < (1 << (2 * stage))) continue;
      part = 0;
      sum_chips = real'(longint'(dump_chips) << (2 * stage));
      noise_var = 1.0 / (2.0 * sum_chips * from_db(chip_snr_db)) *
          (1024.0 / (2.0 * PI * sum_chips)) ** 2;

      // Take the angle of the mean error over both sums, or keep the sum as the reference
      if (reference) begin
        loop = '{
            '{1.0 - g / 2.0, -g / 2.0, -1.0, g},
            '{1.0, 0.0, 0.0, 0.0},
            '{b / 2.0, b / 2.0, 1.0, -b},
            '{0.0, 0.0, 0.0, 0.0}
        };
        weight = '{-g, 0.0, b, 1.0};
      end else begin
        loop = '{
            '{1.0, 0.0, 0.0, 0.0},
            '{1.0, 0.0, 0.0, 0.0},
            '{0.0, 0.0, 1.0, 0.0},
            '{0.0, 0.0, 0.0, 0.0}
        };
        weight = '{0.0, 0.0, 0.0, 1.0};
      end

      // Carry the mean and the covariance through the sum
      foreach (mean[i]) begin
        next_mean[i] = 0.0;
        foreach (mean[k]) next_mean[i] += loop[i][k] * mean[k];
      end
      foreach (cov[i, j]) begin
        next_cov[i][j] = noise_var * weight[i] * weight[j];
        foreach (mean[k]) foreach (mean[l]) next_cov[i][j] += loop[i][k] * cov[k][l] * loop[j][l];
      end
      mean = next_mean;
      cov  = next_cov;

      // Step the stage and clear the rate after its last update at the old length
      if (reference) begin
        updates++;
        if (stage < steps && updates == (1 << (k1 + 1)) && c + 2 * (stage + 1) <= 16) begin
          stage++;
          updates = 0;
          reference = 0;
          mean[2] = 0.0;
          for (int i = 0; i < 4; i++) begin
            cov[i][2] = 0.0;
            cov[2][i] = 0.0;
          end
          continue;
        end
      end
      reference = 1;
    end
    return ((mean[0] < 0.0 ? -mean[0] : mean[0]) + 3.0 * $sqrt(cov[0][0])) * real'(settings.sf) /
        1024.0;
  endfunction

  // Replace a drawn pull-in that leaves too much for the unique word with the rule's settings
  // This runs after every draw, so the $urandom sequence and every drawn field stay as they were.
  // The preamble, the timeout and the drift of a merging path follow the new pull-in.
  function void derive_pull_in();
    int symbols = settings.preamble_symbols;
    real limit = pull_in_limit_cycles();
    if (pull_in_residual_cycles(
            settings.dump_chips,
            settings.fll_k1,
            settings.fll_k2,
            settings.fll_steps,
            settings.fll_dumps,
            effective_db
        ) <= limit)
      return;
    settings.dump_chips = 256;
    settings.fll_k1 = 2;
    settings.fll_k2 = 0;
    for (int s = 0; s <= PULL_IN_STEPS_MAX; s++) begin
      settings.fll_steps = s;
      settings.fll_dumps = 3 * ((4 << (2 * s)) - 1);
      if (pull_in_residual_cycles(256, 2, 0, s, settings.fll_dumps, effective_db) <= limit) break;
    end
    split_preamble();
    settings.uw_timeout += settings.preamble_symbols - symbols;
    set_merge_drift();
  endfunction

  // Lengthen the preamble for the preamble run and the unique word's reference symbol
  // The draw keeps the formula without these terms, so the $urandom sequence and every drawn
  // field stay as they were, as in derive_pull_in.
  function void derive_after_handoff();
    int symbols = settings.preamble_symbols;
    int lead = settings.lead_chips;
    drawn_preamble_chips = settings.preamble_chips();
    settings.after_handoff_terms = 1;
    split_preamble();
    if (settings.preamble_symbols == symbols && settings.lead_chips == lead) return;
    settings.uw_timeout += settings.preamble_symbols - symbols;
    set_merge_drift();
  endfunction

  // Mean cell of one dwell on the burst alone over that of noise at the same power
  // The offsets are taken a whole chip apart from code phase 0, with no pulse and no carrier. By
  // Parseval's relation the mean over the bins is the sum of the segments' squared sums.
  function real burst_mean_ratio(tb_code code);
    int  length = 64 * settings.segments;
    real total = 0.0;
    for (int shift = 0; shift < settings.window / 2; shift++) begin
      for (int s = 0; s < settings.segments; s++) begin
        int sum = 0;
        for (int j = 64 * s; j < 64 * s + 64; j++) sum += code.sign(j) * code.sign(j + shift);
        total += real'(sum) * real'(sum);
      end
    end
    return total / (real'(settings.window / 2) * length);
  endfunction

  // Raise MAG_SHIFT until T1 times the largest mean cell of a round stays below full scale
  // This runs once the code is built, after every $urandom call of the draw.
  function void derive_mag_shift(tb_code code);
    real ratio = burst_mean_ratio(code);
    real largest = 98.0 * settings.dwells[0] * 64.0 * settings.segments * (ratio > 1.0 ? ratio :
        1.0);
    real limit = 65535.0 * 256.0 / settings.thresh[0];
    int drawn = settings.mag_shift;
    while (largest / real'(longint'(1) << settings.mag_shift) + 0.5 >= limit &&
           settings.mag_shift < 31)
    settings.mag_shift++;
    $display(
        "random: burst mean cell %.2f times that of noise, largest mean cell %.0f, MAG_SHIFT %0d (drawn %0d)",
        ratio, largest / real'(longint'(1) << settings.mag_shift), settings.mag_shift, drawn);
  endfunction

  // Draw until a configuration fits, then set what follows from it
  function void draw();
    int tries = 0;
    while (!draw_once()) begin
      tries++;
      if (tries > 200) begin
        tb_log::fail("no configuration fits the sample budget after 200 draws");
        break;
      end
    end
    settings.bursts = bursts;
    settings.data_symbols = data_first;
    settings.later_data = data_later;
    settings.gap_chips = gaps[1];
    settings.uw_timeout = settings.preamble_symbols + settings.uw_length + 16 + pick(0, 32);
    draw_events();
    derive_pull_in();
    derive_after_handoff();
    settings.amplitude = settings.auto_amplitude();
    settings.allow_uw_miss = 1;
    settings.allow_truncation = 1;
    set_allowances();
  endfunction

  // Noise cells that pass every level over the seed's search runs
  // The levels run back to back on overlapping samples as well, so the least likely level bounds
  // the rate instead of the product of all levels.
  function real false_alarm_mean();
    real runs = real'(budget_samples) / (settings.window * settings.dwells[0]);
    real cells = 16.0 * settings.window;
    real pass = 1.0;
    for (int l = 0; l < settings.levels; l++) begin
      real level = overlap_pfa(settings.dwells[l], real'(settings.thresh[l]) / 256.0);
      if (level < pass) pass = level;
    end
    return runs * cells * pass;
  endfunction

  // Bit errors and missed bursts that the drawn SNR explains
  function void set_allowances();
    longint bits = 0;
    for (int b = 0; b < bursts; b++)
    if (b != decoy_burst) bits += longint'(data_of(b)) * settings.bits_per_symbol();
    allowed_errors = poisson_allowance(bits * bit_error_rate, MISS_TAIL);
    allowed_misses = binomial_allowance(bursts, 1.0 - burst_pd + uw_risk, MISS_TAIL);
    allowed_false_alarms = poisson_allowance(false_alarm_mean(), MISS_TAIL);
    settings.max_errors = allowed_errors;
  endfunction

  function void show();
    $display(
        "random: seed %0d, %s SF %0d (%s), %s period %0d, degree %0d, poly 0x%0h 0x%0h, %s search",
        settings.seed, settings.dqpsk ? "DQPSK" : "DBPSK", settings.sf, sf_kind, code_kind,
        settings.period, settings.degree, settings.poly_a, settings.poly_b,
        settings.triggered ? "triggered" : "periodic");
    $display(
        "random: M %0d N %0d L %0d K %0d %0d %0d, pull-in %0d x %0d chips, %s discriminator, E-L %0d",
        64 * settings.segments, settings.window, settings.levels, settings.dwells[0],
        settings.dwells[1], settings.dwells[2], settings.fll_dumps, settings.dump_chips,
        settings.dot_disc ? "dot-product" : "power", settings.el_offset);
    $display(
        "random: FLL K1 %0d K2 %0d STEPS %0d, residual %.4f cycle per symbol at most, limit %.4f",
        settings.fll_k1, settings.fll_k2, settings.fll_steps,
        pull_in_residual_cycles(settings.dump_chips, settings.fll_k1, settings.fll_k2,
                                settings.fll_steps, settings.fll_dumps, effective_db),
        pull_in_limit_cycles());
    $display(
        "random: preamble %0d chips (%s, formula %0d), UW %0d symbols 0x%0h, %0d errors allowed, distance %0d, timeout %0d",
        settings.preamble_chips(), preamble_kind, settings.formula_chips(), settings.uw_length,
        settings.uw_pattern, settings.uw_max_err, uw_distance, settings.uw_timeout);
    $display("random: %0d chips after the hand-off (pull-in %0d, preamble run %0d, reference %0d), preamble %0d chips as drawn without the run and reference terms",
             settings.after_handoff_chips(), settings.pull_in_chips(), settings.path_run_chips(),
             2 * settings.sf - 1, drawn_preamble_chips);
    begin
      string levels = "";
      for (int l = 0; l < settings.levels; l++)
      levels = {
        levels,
        $sformatf(", level %0d K %0d T 0x%04h", l + 1, settings.dwells[l], settings.thresh[l])
      };
      $display("random: thresholds for %.0e per cell with the dwells' overlap%s", settings.pfa,
               levels);
    end
    $display("random: %0d bursts, data %0d then %0d symbols, gaps %0d %0d %0d %0d chips", bursts,
             data_first, data_later, gaps[0], gaps[1], gaps[2], gaps[3]);
    $display("random: %.1f ppm, carrier %.3f bins, %0d paths, rate %.3f, ready %0d%%", settings.ppm,
             settings.freq_bins, settings.paths, settings.rate, settings.ready_percent);
    for (int p = 0; p < settings.paths; p++)
    $display(
        "random: path %0d delay %.3f chips gain %.3f %.3fj drift %.1f ppm",
        p,
        settings.delay_chips[p],
        settings.gain_re[p],
        settings.gain_im[p],
        settings.drift_ppm[p]
    );
    $display(
        "random: operating point %.2f dB (acquisition %.2f, BER %.2f), margin %.2f, effective %.2f, noise %.2f dB",
        point_db, acq_point_db, ber_point_db, margin_db, effective_db, settings.snr_db);
    $display(
        "random: BER %.2e, burst Pd %.6f, UW risk %.1e, allowed %0d bit errors, %0d missed bursts, %0d false hand-offs",
        bit_error_rate, burst_pd, uw_risk, allowed_errors, allowed_misses, allowed_false_alarms);
    $display(
        "random: events: update in burst %0d, reset %s burst %0d, abort in burst %0d, decoy burst %0d, stall in burst %0d for %0d cycles",
        update_burst, reset_in_data ? "inside" : "after", reset_burst, abort_burst, decoy_burst,
        stall_burst, stall_cycles);
  endfunction
endclass
