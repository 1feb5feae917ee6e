// Test settings from plusargs

class tb_settings;
  // Enable to the first search run, plus the long start of the acquisition engine, in samples
  localparam int FIRST_RUN_SAMPLES = 8;
  localparam int LONG_START_SAMPLES = 576;
  localparam int RRC_DELAY_SAMPLES = 16;

  string test = "burst";
  string dir = "./";
  int seed = 1;

  // Burst format
  bit dqpsk = 1;
  int sf = 16;
  int period = 1023;
  bit stored = 0;
  int degree = 10;
  int poly_a = 'h009;
  int fill_a = 'h3FF;
  int poly_b = 'h34D;
  int fill_b = 'h3FF;
  bit triggered = 0;
  bit dot_disc = 0;
  int lead_chips = 0;
  int code_start = 0;
  int code_step = 0;
  int preamble_symbols = 0;
  int preamble_margin_chips = 256;
  bit after_handoff_terms = 0;
  bit exact_preamble = 0;
  int uw_length = 0;
  int uw_max_err = 2;
  int uw_timeout = 0;
  logic [127:0] uw_pattern = 128'h0;
  int data_symbols = 64;
  int data_fill = -1;
  int later_data = -1;
  int abort_after_uw = -1;
  int bursts = 2;
  int gap_chips = 4096;
  int first_gap_chips = 512;
  int gap_sweep_chips = 0;
  int arrival_dwell = -1;
  longint noise_samples = 0;

  // Acquisition and loops
  int segments = 16;
  int window = 256;
  int refused_window = 0;
  int refused_rule = 0;
  int path_thresh = -1;
  int path_window = 32;
  int reacq_window = 32;
  int in_shift = 4;
  int mag_shift = 8;
  int levels = 1;
  int dwells[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
  int thresh[8] = '{-1, -1, -1, -1, -1, -1, -1, -1};
  real pfa = 1.0e-8;
  int fll_k1 = 4;
  int fll_k2 = 8;
  int fll_dumps = 16;
  int fll_steps = 0;
  int dump_chips = 64;
  int el_offset = 32;
  int dll_k1 = 4;
  int dll_k2 = 10;
  int lock_dwell = 4;
  int lock_thresh = -1;
  int lock_max = 16;
  int reacq_timeout = 64;

  // Channel
  real snr_db = 6.0;
  real amplitude = 0.0;
  real rail_rms = 300.0;
  real ppm = 0.0;
  real freq_bins = 0.0;
  int search_centre = 0;
  real phase = 0.3;
  int paths = 1;
  real delay_chips[4] = '{0.0, 3.0, 7.0, 11.0};
  real drift_ppm[4] = '{0.0, 0.0, 0.0, 0.0};
  real gain_re[4] = '{1.0, 0.5, 0.3, 0.2};
  real gain_im[4] = '{0.0, 0.0, 0.0, 0.0};
  real rolloff = 0.35;
  bit noise = 1;
  int fade_symbol = -1;

  // Fade of bursts 0 to 3 from data symbol fade_at for fade_for symbols (0: to the burst end), and
  // a move of every path in chips from the middle of the fade
  int fade_at[4] = '{-1, -1, -1, -1};
  int fade_for[4] = '{0, 0, 0, 0};
  real move_chips[4] = '{0.0, 0.0, 0.0, 0.0};
  // Data symbols after the fade starts that may still be decided, and after the path returns that
  // may be erased or wrong
  int fade_allow = -1;
  int return_allow = 48;
  // Bit errors allowed in the return_allow symbols from the path's return (-1: any)
  int return_errors = -1;
  // Symbols of the gap in which a finger may be locked on noise, which the timeout does not count
  int lock_allow = 0;
  // Fade in the data of every burst, after which every path arrives later
  int move_fade_symbol = -1;
  int move_fade_symbols = 0;
  real move_fade_chips = 0.0;
  // Data symbols of every burst from which path p is on air and from which it is off again
  int on_at[4] = '{-1, -1, -1, -1};
  int off_at[4] = '{-1, -1, -1, -1};

  // Drive, sink and run control
  real rate = 0.5;
  int ready_percent = 100;
  bit write_samples = 1;
  int max_errors = 0;
  int max_erasures = -1;
  int max_lock_losses = -1;
  int min_fingers = 0;
  // Most fingers a complete report may name, 0 for no limit
  int max_fingers = 0;
  // Path on which every matched report must name data symbol 0
  int main_path = -1;
  int soft_shift = -1;
  real soft_flat = 0.0;
  int soft_head = 6;
  int soft_tail = 0;
  bit allow_uw_miss = 0;
  bit allow_truncation = 0;
  longint max_cycles = 0;
  int drain_cycles = 40000;
  int tail_samples = 4096;
  // DUT sample count preset at reset, to cross the wrap of the count
  longint index_preset = 0;

  function void read_plusargs();
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("dir=%s", dir));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("dqpsk=%d", dqpsk));
    void'($value$plusargs("sf=%d", sf));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("stored=%d", stored));
    void'($value$plusargs("degree=%d", degree));
    void'($value$plusargs("poly_a=%h", poly_a));
    void'($value$plusargs("fill_a=%h", fill_a));
    void'($value$plusargs("poly_b=%h", poly_b));
    void'($value$plusargs("fill_b=%h", fill_b));
    void'($value$plusargs("triggered=%d", triggered));
    void'($value$plusargs("dot_disc=%d", dot_disc));
    void'($value$plusargs("path_thresh=%h", path_thresh));
    void'($value$plusargs("path_window=%d", path_window));
    void'($value$plusargs("reacq_window=%d", reacq_window));
    void'($value$plusargs("lead_chips=%d", lead_chips));
    void'($value$plusargs("code_start=%d", code_start));
    void'($value$plusargs("code_step=%d", code_step));
    void'($value$plusargs("preamble=%d", preamble_symbols));
    void'($value$plusargs("preamble_margin=%d", preamble_margin_chips));
    void'($value$plusargs("exact_preamble=%d", exact_preamble));
    void'($value$plusargs("handoff_terms=%d", after_handoff_terms));
    void'($value$plusargs("uw_length=%d", uw_length));
    void'($value$plusargs("uw_max_err=%d", uw_max_err));
    void'($value$plusargs("uw_timeout=%d", uw_timeout));
    void'($value$plusargs("data=%d", data_symbols));
    void'($value$plusargs("data_fill=%d", data_fill));
    void'($value$plusargs("later_data=%d", later_data));
    void'($value$plusargs("abort_after_uw=%d", abort_after_uw));
    void'($value$plusargs("bursts=%d", bursts));
    void'($value$plusargs("gap=%d", gap_chips));
    void'($value$plusargs("first_gap=%d", first_gap_chips));
    void'($value$plusargs("gap_sweep=%d", gap_sweep_chips));
    void'($value$plusargs("arrival_dwell=%d", arrival_dwell));
    void'($value$plusargs("noise_samples=%d", noise_samples));
    void'($value$plusargs("segments=%d", segments));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("refused_window=%d", refused_window));
    void'($value$plusargs("refused_rule=%d", refused_rule));
    void'($value$plusargs("in_shift=%d", in_shift));
    void'($value$plusargs("mag_shift=%d", mag_shift));
    void'($value$plusargs("levels=%d", levels));
    void'($value$plusargs("k1=%d", dwells[0]));
    void'($value$plusargs("k2=%d", dwells[1]));
    void'($value$plusargs("k3=%d", dwells[2]));
    void'($value$plusargs("k4=%d", dwells[3]));
    void'($value$plusargs("k5=%d", dwells[4]));
    void'($value$plusargs("k6=%d", dwells[5]));
    void'($value$plusargs("k7=%d", dwells[6]));
    void'($value$plusargs("k8=%d", dwells[7]));
    void'($value$plusargs("t1=%h", thresh[0]));
    void'($value$plusargs("t2=%h", thresh[1]));
    void'($value$plusargs("t3=%h", thresh[2]));
    void'($value$plusargs("t4=%h", thresh[3]));
    void'($value$plusargs("t5=%h", thresh[4]));
    void'($value$plusargs("t6=%h", thresh[5]));
    void'($value$plusargs("t7=%h", thresh[6]));
    void'($value$plusargs("t8=%h", thresh[7]));
    void'($value$plusargs("pfa=%f", pfa));
    void'($value$plusargs("fll_k1=%d", fll_k1));
    void'($value$plusargs("fll_k2=%d", fll_k2));
    void'($value$plusargs("fll_dumps=%d", fll_dumps));
    void'($value$plusargs("fll_steps=%d", fll_steps));
    void'($value$plusargs("dump_chips=%d", dump_chips));
    void'($value$plusargs("el_offset=%d", el_offset));
    void'($value$plusargs("dll_k1=%d", dll_k1));
    void'($value$plusargs("dll_k2=%d", dll_k2));
    void'($value$plusargs("lock_dwell=%d", lock_dwell));
    void'($value$plusargs("lock_thresh=%h", lock_thresh));
    void'($value$plusargs("lock_max=%d", lock_max));
    void'($value$plusargs("reacq_timeout=%d", reacq_timeout));
    void'($value$plusargs("snr=%f", snr_db));
    void'($value$plusargs("amplitude=%f", amplitude));
    void'($value$plusargs("rail_rms=%f", rail_rms));
    void'($value$plusargs("ppm=%f", ppm));
    void'($value$plusargs("freq=%f", freq_bins));
    void'($value$plusargs("search_centre=%h", search_centre));
    void'($value$plusargs("paths=%d", paths));
    void'($value$plusargs("delay0=%f", delay_chips[0]));
    void'($value$plusargs("delay1=%f", delay_chips[1]));
    void'($value$plusargs("delay2=%f", delay_chips[2]));
    void'($value$plusargs("delay3=%f", delay_chips[3]));
    void'($value$plusargs("drift1=%f", drift_ppm[1]));
    void'($value$plusargs("gain0=%f", gain_re[0]));
    void'($value$plusargs("gain1=%f", gain_re[1]));
    void'($value$plusargs("gain2=%f", gain_re[2]));
    void'($value$plusargs("gain3=%f", gain_re[3]));
    void'($value$plusargs("rolloff=%f", rolloff));
    void'($value$plusargs("noise=%d", noise));
    void'($value$plusargs("fade=%d", fade_symbol));
    void'($value$plusargs("fade_at0=%d", fade_at[0]));
    void'($value$plusargs("fade_at1=%d", fade_at[1]));
    void'($value$plusargs("fade_at2=%d", fade_at[2]));
    void'($value$plusargs("fade_at3=%d", fade_at[3]));
    void'($value$plusargs("fade_for0=%d", fade_for[0]));
    void'($value$plusargs("fade_for1=%d", fade_for[1]));
    void'($value$plusargs("fade_for2=%d", fade_for[2]));
    void'($value$plusargs("fade_for3=%d", fade_for[3]));
    void'($value$plusargs("move0=%f", move_chips[0]));
    void'($value$plusargs("move1=%f", move_chips[1]));
    void'($value$plusargs("move2=%f", move_chips[2]));
    void'($value$plusargs("move3=%f", move_chips[3]));
    void'($value$plusargs("fade_allow=%d", fade_allow));
    void'($value$plusargs("return_allow=%d", return_allow));
    void'($value$plusargs("return_errors=%d", return_errors));
    void'($value$plusargs("lock_allow=%d", lock_allow));
    void'($value$plusargs("move_fade_symbol=%d", move_fade_symbol));
    void'($value$plusargs("move_fade_symbols=%d", move_fade_symbols));
    void'($value$plusargs("move_fade_chips=%f", move_fade_chips));
    void'($value$plusargs("index_preset=%d", index_preset));
    void'($value$plusargs("on_at1=%d", on_at[1]));
    void'($value$plusargs("on_at2=%d", on_at[2]));
    void'($value$plusargs("on_at3=%d", on_at[3]));
    void'($value$plusargs("off_at1=%d", off_at[1]));
    void'($value$plusargs("off_at2=%d", off_at[2]));
    void'($value$plusargs("off_at3=%d", off_at[3]));
    void'($value$plusargs("rate=%f", rate));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("write_samples=%d", write_samples));
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($value$plusargs("max_erasures=%d", max_erasures));
    void'($value$plusargs("max_lock_losses=%d", max_lock_losses));
    void'($value$plusargs("min_fingers=%d", min_fingers));
    void'($value$plusargs("max_fingers=%d", max_fingers));
    void'($value$plusargs("main_path=%d", main_path));
    void'($value$plusargs("soft_shift=%d", soft_shift));
    void'($value$plusargs("soft_flat=%f", soft_flat));
    void'($value$plusargs("soft_head=%d", soft_head));
    void'($value$plusargs("soft_tail=%d", soft_tail));
    void'($value$plusargs("allow_uw_miss=%d", allow_uw_miss));
    void'($value$plusargs("allow_truncation=%d", allow_truncation));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("drain=%d", drain_cycles));
    void'($value$plusargs("tail=%d", tail_samples));
    if (!$value$plusargs("uw=%h", uw_pattern)) uw_pattern = default_uw();
    if (later_data < 0) later_data = data_symbols;
    if (amplitude <= 0.0) amplitude = auto_amplitude();
    if (fade_allow < 0) fade_allow = lock_max * (lock_dwell == 0 ? 1 : lock_dwell) + 4;

    // Thresholds for the false-alarm rate per cell
    for (int l = 0; l < 8; l++) if (thresh[l] < 0) thresh[l] = threshold_register(dwells[l], pfa);

    // Split the formula's length into lead chips and whole symbols
    if (exact_preamble) begin
      lead_chips = formula_chips() % sf;
      preamble_symbols = formula_chips() / sf;
    end

    // A 32-bit unique word, and a timeout that outlasts the preamble
    // Noise only
    if (test == "noise") bursts = 0;

    // Place the first burst on a dwell of the search
    if (arrival_dwell >= 0) first_gap_chips = arrival_gap_chips();

    if (uw_length <= 0) uw_length = 32 / bits_per_symbol();
    if (uw_timeout <= 0) begin
      uw_timeout = (preamble_chips() + sf - 1) / sf + uw_length + 16;
      if (uw_timeout < 256) uw_timeout = 256;
    end
    if (dir.len() > 0 && dir.substr(dir.len() - 1, dir.len() - 1) != "/") dir = {dir, "/"};
  endfunction

  // Whether burst b fades, and whether its path stays away to the burst end
  function bit faded(int b);
    return b >= 0 && b < 4 && fade_at[b] >= 0;
  endfunction

  function bit fade_permanent(int b);
    return faded(b) && fade_for[b] <= 0;
  endfunction

  // Draw a fixed pseudo-random unique word
  function logic [127:0] default_uw();
    logic [127:0] word = 128'h0;
    int unsigned state = 32'h1234_5678;
    for (int i = 0; i < 128; i++) begin
      state   = state * 1103515245 + 12345;
      word[i] = state[16];
    end
    return word;
  endfunction

  // Probability that the sum of K unit exponential cells exceeds K t
  static function real cell_pfa(int dwells, real t);
    real x = dwells * t;
    real term = 1.0;
    real sum = 1.0;
    for (int i = 1; i < dwells; i++) begin
      term = term * x / i;
      sum += term;
    end
    return $exp(-x) * sum;
  endfunction

  // Threshold over the mean cell in 8.8, as floating.acq_threshold_register gives it
  static function int threshold_register(int dwells, real pfa);
    real low = 0.0;
    real high = 255.0;
    int  value;
    if (dwells < 1) dwells = 1;
    repeat (60) begin
      real middle = 0.5 * (low + high);
      if (cell_pfa(dwells, middle) > pfa) low = middle;
      else high = middle;
    end
    value = int'($floor(256.0 * 0.5 * (low + high) + 0.5));
    return value > 'hFFFF ? 'hFFFF : value;
  endfunction

  // Channel chips between the end of the last data symbol and the restart of the search
  function int guard_chips();
    real longest = 0.0;
    for (int p = 0; p < paths; p++) if (delay_chips[p] > longest) longest = delay_chips[p];
    return int'($ceil((GUARD_SAMPLES + GUARD_CYCLES * rate) / chip_samples() + longest)) + 1;
  endfunction

  // Chip amplitude that puts the RMS of each rail at rail_rms
  function real auto_amplitude();
    real paths_power = 0.0;
    real noise_share = noise ? 1.0 / $pow(10.0, snr_db / 10.0) : 0.0;
    for (int p = 0; p < paths; p++)
    paths_power += gain_re[p] * gain_re[p] + gain_im[p] * gain_im[p];
    return $sqrt(2.0 * rail_rms * rail_rms / (paths_power / 2.0 + noise_share));
  endfunction

  function int bits_per_symbol();
    return dqpsk ? 2 : 1;
  endfunction

  function int uw_bits();
    return uw_length * bits_per_symbol();
  endfunction

  function int pull_in_chips();
    return fll_dumps * dump_chips;
  endfunction

  function int filter_chips();
    return 64 * segments;
  endfunction

  // Span of the preamble run from finger 0's first chip, PATH.WINDOW at 32
  // e is given only as 0 from M = 512 and 434 chips at M = 64, so 434 stands for every smaller M.
  function int path_run_chips();
    int run_move = (filter_chips() >= 512) ? 0 : 434;
    if (paths < 2 || period < filter_chips() - 1) return 0;
    return filter_chips() + window / 4 + run_move + 32;
  endfunction

  // Chips after finger 0's first chip, with one whole symbol ahead of the unique word at any alignment
  function int after_handoff_chips();
    int chips = pull_in_chips();
    if (!after_handoff_terms) return chips;
    if (path_run_chips() > chips) chips = path_run_chips();
    if (2 * sf - 1 > chips) chips = 2 * sf - 1;
    return chips;
  endfunction

  // Jump latency of generator 0, as the code generator guide gives it
  function int jump_cycles();
    int bits = 1;
    int work;
    if (stored) return 20;
    while (bits < 24 && ((period - 1) >> bits) != 0) bits++;
    work = bits * ((degree + 5) / 6);
    if (2 * degree - 1 > work) work = 2 * degree - 1;
    return work + 4;
  endfunction

  // Hand-off time h in chips at the worse of one sample per cycle and one every other cycle for
  // the rate: 26 cycles to the start of the arithmetic, the lead of the channel control guide and
  // a sample of rounding
  function int handoff_chips();
    int pace = (rate > 0.5) ? 64 : 33;
    int arm = (jump_cycles() > 16) ? jump_cycles() - 12 : 4;
    int extra = (2 * dump_chips < 18) ? 18 - 2 * dump_chips : 0;
    int jump_lead = (arm + 24) * pace / 64;
    int carrier_lead = 34 * pace / 64 + extra;
    int samples = (26 * pace + 63) / 64 + ((jump_lead > carrier_lead) ? jump_lead : carrier_lead) + 1;
    return (samples + 1) / 2;
  endfunction

  // Preamble that the carrier check needs with N below 2P, the larger of 2M + N + F + h + e + c
  // and the periodic formula with F raised to M + h + e + c, with c of 26 chips at one sample per
  // cycle and 13 at one every other cycle, and e at its bound 658 + N/8 - 2M
  function int carrier_check_chips();
    int move = 658 + window / 8 - 2 * filter_chips();
    int tail = handoff_chips() + ((rate > 0.5) ? 26 : 13);
    int later = 0;
    int part_filled;
    int latest;
    if (triggered || window >= 2 * period) return 0;
    if (move < 0) move = 0;
    for (int l = 1; l < levels; l++) later += dwells[l];
    part_filled = 2 * filter_chips() + window + pull_in_chips() + tail + move;
    latest = filter_chips() + (window / 2) * (((2 * period + window - 1) / window + 1) * dwells[0]
        + later + 1);
    if (pull_in_chips() > filter_chips() + tail + move) latest += pull_in_chips();
    else latest += filter_chips() + tail + move;
    return (part_filled > latest) ? part_filled : latest;
  endfunction

  // Shortest preamble of the interface specification
  function int formula_chips();
    int later = 0;
    int half = window / 2;
    int chips;
    for (int l = 1; l < levels; l++) later += dwells[l];
    if (triggered) return filter_chips() + half * (later + 2) + after_handoff_chips();
    chips = filter_chips() + half * (((2 * period + window - 1) / window + 1) * dwells[0] + later + 1)
        + after_handoff_chips();
    return (carrier_check_chips() > chips) ? carrier_check_chips() : chips;
  endfunction

  function int preamble_chips();
    if (preamble_symbols > 0) return lead_chips + preamble_symbols * sf;
    return lead_chips + ((formula_chips() + preamble_margin_chips + sf - 1) / sf) * sf;
  endfunction

  // Gap before the first burst that completes its first M chips in the middle of dwell
  // arrival_dwell, with the search dwells back to back from the first run after enable
  function int arrival_gap_chips();
    real first_dwell = FIRST_RUN_SAMPLES + LONG_START_SAMPLES;
    real arrival = first_dwell + (real'(arrival_dwell) + 0.5) * window;
    real start = arrival - (filter_chips() - 1 + delay_chips[0]) * chip_samples() - RRC_DELAY_SAMPLES;
    if (start < 0.0) begin
      tb_log::fail($sformatf("dwell %0d ends before a burst can fill the filter", arrival_dwell));
      return 0;
    end
    return int'(start / chip_samples());
  endfunction

  function real chip_samples();
    return 2.0 / (1.0 + ppm * 1.0e-6);
  endfunction

  function void show();
    string modulation = dqpsk ? "DQPSK" : "DBPSK";
    string source = stored ? "stored code" : "Gold pair";
    string search = triggered ? "triggered" : "periodic";
    $display("settings: test %s seed %0d %s SF %0d period %0d %s %s", test, seed, modulation, sf,
             period, source, search);
    $display(
        "settings: preamble %0d chips (formula %0d), UW %0d symbols, data %0d symbols, %0d bursts, gap %0d chips",
        preamble_chips(), formula_chips(), uw_length, data_symbols, bursts, gap_chips);
    $display(
        "settings: M %0d N %0d K1 %0d L %0d, T1 0x%04h for %.0e per cell, UW %0d errors, timeout %0d symbols",
        filter_chips(), window, dwells[0], levels, thresh[0], pfa, uw_max_err, uw_timeout);
    $display(
        "settings: chip SNR %.2f dB, %.1f ppm, carrier %.3f bins, %0d paths, rate %.3f, ready %0d%%",
        snr_db, ppm, freq_bins, paths, rate, ready_percent);
    if (search_centre != 0)
      $display(
          "settings: search centre 0x%08h (%.3f bins)",
          search_centre,
          real'(search_centre) / 2097152.0
      );
    for (int p = 0; p < paths; p++)
    if (paths > 1 || on_at[p] >= 0 || off_at[p] >= 0)
      $display(
          "settings: path %0d delay %.2f chips gain %.2f, on from data symbol %0d, off from %0d",
          p,
          delay_chips[p],
          gain_re[p],
          on_at[p],
          off_at[p]
      );
    if (arrival_dwell >= 0)
      $display(
          "settings: first burst fills the filter in dwell %0d (gap %0d chips)",
          arrival_dwell,
          first_gap_chips
      );
  endfunction
endclass
