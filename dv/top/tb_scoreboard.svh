// Stream scoreboard

class tb_scoreboard;
  localparam real HALF_BIN = 1048576.0;
  // Per-burst boundary bound: tail probability and implementation-loss margin
  localparam real BOUND_TAIL = 1.0e-6;
  localparam real BOUND_MARGIN_DB = 2.0;
  localparam int COMBINER_CYCLES = 31;
  localparam int TAIL_CHIPS = 64;

  tb_settings settings;
  tb_channel channel;
  tb_front_end front_end;
  tb_axis_sink sink;
  tb_code code;

  // Burst being assembled, and the channel sample at which its report completed
  int values[$];
  longint arrival = 0;
  logic [63:0] report[REPORT_WORDS];
  int report_count = 0;
  int data_words = 0;
  bit partial_seen = 0;

  // Totals
  int next_sequence = 0;
  int reports = 0;
  int complete = 0;
  int truncated = 0;
  int uw_misses = 0;
  int lost = 0;
  int summaries = 0;
  int false_alarms = 0;
  int chance_matches = 0;
  bit freq_excused = 0;
  int freq_unchecked = 0;
  int freq_unsearched = 0;
  longint symbols_delivered = 0;
  longint bits_scored = 0;
  longint bit_errors = 0;
  // Bits of erased symbols among the scored ones, kept apart from bit_errors for max_errors
  longint erased_bits = 0;
  // Bits of carried symbols that no report delivered, from truncated and unreported bursts
  longint undelivered_bits = 0;
  longint erasures = 0;
  int last_sequence = -1;
  int multipath_reports = 0;
  real soft_head_sum = 0.0;
  real soft_tail_sum = 0.0;
  int soft_head_count = 0;
  int soft_tail_count = 0;

  // Channel sample index at the end event and at the return to SEARCH, by sequence number
  longint end_index[int];
  longint search_index[int];
  int guard_waiting = -1;
  // Samples by which the latest finger in lock trails the main finger at the last data symbol
  real finger_lag[int];
  // Set by a bench that has a DUT to watch; the scoreboard's own self-test has none
  bit guard_watched = 1'b0;
  // Channel sample index of every burst start, by sequence number
  longint start_index[int];
  // Channel sample index of every entry to REACQ, with the sequence number of its burst
  int reacq_seq[$];
  longint reacq_index[$];
  bit in_reacq = 1'b0;

  // Status, truncation code and finger mask of every report, for coverage
  int report_log[$];

  // Every report in order (word w in bits 64w+63:64w) with the data words before it
  logic [REPORT_WORDS*STREAM_BITS-1:0] history[$];
  int history_words[$];

  function new(tb_settings settings, tb_channel channel, tb_front_end front_end, tb_axis_sink sink,
               tb_code code);
    this.settings = settings;
    this.channel = channel;
    this.front_end = front_end;
    this.sink = sink;
    this.code = code;
  endfunction

  task run();
    stream_word_t word;
    forever begin
      sink.words.get(word);
      take(word);
    end
  endtask

  // Note the end event of every burst and the following return to SEARCH
  function void watch_guard(bit ended, int seq, bit search);
    guard_watched = 1'b1;
    if (ended) begin
      end_index[seq] = front_end.next_index;
      guard_waiting  = seq;
    end else if (search && guard_waiting >= 0) begin
      search_index[guard_waiting] = front_end.next_index;
      guard_waiting = -1;
    end
  endfunction

  // Note the start of every burst, which follows its hand-off
  function void watch_start(bit start, int seq);
    if (start) start_index[seq] = front_end.next_index;
  endfunction

  // Channel sample of the first chip of a burst on its earliest path
  function real first_chip(tb_burst burst);
    real earliest = channel.delay[0];
    for (int p = 1; p < settings.paths; p++)
    if (channel.delay[p] < earliest) earliest = channel.delay[p];
    return burst.start + earliest;
  endfunction

  // Whether the reported burst was opened before the transmitted burst reached the DUT
  function bit opened_before(tb_burst burst, int seq);
    return start_index.exists(seq) && real'(start_index[seq]) < first_chip(burst);
  endfunction

  // Note every entry to REACQ
  function void watch_reacq(bit reacq, int seq);
    if (reacq && !in_reacq) begin
      reacq_seq.push_back(seq);
      reacq_index.push_back(front_end.next_index);
    end
    in_reacq = reacq;
  endfunction

  // Note how far the latest finger in lock trails the main finger as the last data symbol passes
  function void watch_lag(int seq, real samples);
    finger_lag[seq] = samples;
  endfunction

  // The search must restart within the guard time after the burst's last sample on its path.
  // The interface specification (Bursts) extends the guard by the delay of the latest path that
  // a finger in lock tracks, up to 64 chips. A finger on a code side lobe where no channel path
  // lies counts as well, so the delay is taken from the fingers rather than the channel.
  function void check_guard(string name, tb_burst burst, int path, int seq);
    real last = channel.end_time(burst, path);
    real spread = 0.0;
    real allowed;
    real to_end;
    real to_search;
    if (!end_index.exists(seq) || !search_index.exists(seq)) begin
      tb_log::fail($sformatf("%s: no end event or no return to SEARCH seen", name));
      return;
    end
    if (!finger_lag.exists(seq)) begin
      tb_log::fail($sformatf("%s: no last data symbol seen for the guard", name));
      return;
    end
    spread = finger_lag[seq];
    if (spread > TAIL_CHIPS * channel.chip_period) spread = TAIL_CHIPS * channel.chip_period;
    allowed = (real'(GUARD_SAMPLES) + spread) / settings.rate + real'(GUARD_CYCLES);
    to_end = (real'(end_index[seq]) - last) / settings.rate;
    to_search = (real'(search_index[seq]) - last) / settings.rate;
    tb_log::check(to_search <= allowed, $sformatf(
                  "%s: search restarts %.0f cycles after the last sample on path %0d (end event at %.0f), guard %.0f",
                  name,
                  to_search,
                  path,
                  to_end,
                  allowed
                  ));
    tb_log::note($sformatf(
                 "%s: end event %.0f and SEARCH %.0f cycles after the last sample on path %0d (sample %.0f), guard %.0f with a finger lag of %.1f samples",
                 name,
                 to_end,
                 to_search,
                 path,
                 last - real'(front_end.dut_offset),
                 allowed,
                 spread
                 ));
  endfunction

  // Start over after a reset of the DUT
  function void reset();
    end_index.delete();
    search_index.delete();
    finger_lag.delete();
    start_index.delete();
    reacq_seq.delete();
    reacq_index.delete();
    in_reacq = 1'b0;
    guard_waiting = -1;
    values.delete();
    report_count = 0;
    data_words = 0;
    partial_seen = 0;
    next_sequence = 0;
  endfunction

  function bit mid_burst();
    return values.size() > 0 || report_count > 0 || data_words > 0;
  endfunction

  function void take(stream_word_t word);
    if (!word.user) take_data(word);
    else take_report(word);
  endfunction

  // Unpack soft values; the last data word of a burst may be partial
  function void take_data(stream_word_t word);
    int filled = 0;
    tb_log::check(report_count == 0, "data word inside a report");
    tb_log::check(!word.last, "TLAST on a data word");
    tb_log::check(!partial_seen, "data word after a partial data word");
    while (filled < KEEP_BITS && word.keep[filled]) filled++;
    tb_log::check(filled > 0 && word.keep == KEEP_BITS'((1 << filled) - 1), $sformatf(
                  "TKEEP 0x%02h is not a run of low bytes", word.keep));
    if (filled < KEEP_BITS) partial_seen = 1;
    for (int k = 0; k < KEEP_BITS; k++) begin
      logic [7:0] byte_value = word.data[8*k+:8];
      if (k < filled) begin
        int value = int'($signed(byte_value));
        tb_log::check(value >= -31 && value <= 31, $sformatf("soft value %0d outside -31..31", value
                      ));
        values.push_back(value);
      end else begin
        tb_log::check(byte_value == 8'h00, $sformatf("unused byte %0d is 0x%02h", k, byte_value));
      end
    end
    data_words++;
  endfunction

  function void take_report(stream_word_t word);
    tb_log::check(word.keep == '1, $sformatf("report word TKEEP 0x%02h", word.keep));
    tb_log::check(word.last == (report_count == REPORT_WORDS - 1), $sformatf(
                  "TLAST %0d on report word %0d", word.last, report_count));
    report[report_count++] = word.data;
    if (report_count == REPORT_WORDS) begin
      arrival = front_end.next_index;
      finish_burst();
      values.delete();
      report_count = 0;
      data_words   = 0;
      partial_seen = 0;
    end
  endfunction

  // Weighted phase changes that the boundary bank sums, |s1 - s0|^2 / 4 each
  // Boundary m lies between data symbols m - 1 and m. The bank sums boundaries 1 to F - 1 and
  // leaves out those whose decision, 31 cycles after symbol m + 1 starts on the latest finger,
  // comes after the frame point chip.
  function real transitions(tb_burst burst);
    int  log2 = $clog2(burst.sf + 1) - 1;
    int  last = burst.data_symbols - 1;
    int  lead = (log2 < 8) ? (1 << (8 - log2)) - 1 : 0;
    int  frame;
    int  first = burst.preamble_symbols + burst.uw_length;
    real cycles_per_chip = settings.chip_samples() / settings.rate;
    real spread = 0.0;
    real sum = 0.0;
    if (log2 < 23 && last > (1 << (23 - log2)) - 1) last = (1 << (23 - log2)) - 1;
    frame = last - 1 - lead;
    for (int p = 1; p < settings.paths; p++)
    if (tb_channel::magnitude(settings.delay_chips[p] - settings.delay_chips[0]) > spread)
      spread = tb_channel::magnitude(settings.delay_chips[p] - settings.delay_chips[0]);
    for (int m = 1; m < frame; m++) begin
      real ahead = real'((frame - 1 - m) * burst.sf + burst.sf / 4) - spread;
      int  turn = (int'(burst.quarter[first+m]) - int'(burst.quarter[first+m-1]) + 4) % 4;
      if (ahead * cycles_per_chip <= real'(COMBINER_CYCLES)) continue;
      sum += (turn == 2) ? 1.0 : (turn == 0) ? 0.0 : 0.5;
    end
    return sum;
  endfunction

  // Chip SINR of a finger on path p, every other path counted at scale times its power
  function real finger_sinr(int p, real scale);
    real snr = $pow(10.0, settings.snr_db / 10.0);
    real other = 0.0;
    for (int q = 0; q < settings.paths; q++)
    if (q != p) other += settings.gain_re[q] ** 2 + settings.gain_im[q] ** 2;
    return snr * (settings.gain_re[p] ** 2 + settings.gain_im[p] ** 2) / (1.0 + scale * snr * other);
  endfunction

  // Sum over the weakest paths, one per finger; for the bound, interference at twice its power
  // and each finger's SINR reduced by the loss of a one-symbol direction. A test that names the
  // main path holds the main finger there, so that path is counted first.
  function real sinr_sum(int fingers, bit for_bound, int sf);
    real sinr[$];
    real sum = 0.0;
    if (fingers < 1) fingers = 1;
    if (settings.main_path >= 0 && settings.main_path < settings.paths) begin
      real main = finger_sinr(settings.main_path, for_bound ? 2.0 : 1.0);
      sum += for_bound ? main * sf * main / (1.0 + sf * main) : main;
      fingers--;
    end
    for (int p = 0; p < settings.paths; p++)
    if (p != settings.main_path) sinr.push_back(finger_sinr(p, for_bound ? 2.0 : 1.0));
    sinr.sort();
    for (int f = 0; f < fingers && f < sinr.size(); f++)
    sum += for_bound ? sinr[f] * sf * sinr[f] / (1.0 + sf * sinr[f]) : sinr[f];
    return sum;
  endfunction

  // Chips within which the boundary lies but for BOUND_TAIL, or -1 where no bound is given
  function int chip_bound(real k, real rho_bound, int sf);
    real x = k * rho_bound * $pow(10.0, -BOUND_MARGIN_DB / 10.0);
    real chips;
    if (x <= 0.0) return -1;
    if (settings.paths > 1 && sf % code.period == 0) return -1;
    chips = $ln(2.0 / (BOUND_TAIL * (1.0 - $exp(-x)))) / x - 1.0;
    if (chips < 0.0) return 0;

    // Compare the rounded-up bound, not the raw one, with half a symbol
    if ($ceil(chips - 1.0e-9) >= sf / 2.0) return -1;
    return int'($ceil(chips - 1.0e-9));
  endfunction

  // Distance from the stamp to data symbol 0 of a burst on its nearest path
  function real nearest_data(tb_burst burst, longint stamp, output int path);
    real miss = 1.0e30;
    path = -1;
    for (int p = 0; p < settings.paths; p++) begin
      real truth = channel.data_time(burst, p) - front_end.dut_offset;
      real distance = tb_channel::magnitude(real'(stamp) - truth);
      if (distance < miss) begin
        miss = distance;
        path = p;
      end
    end
    return miss;
  endfunction

  // Transmitted bursts whose data symbol 0 has arrived and that follow the last matched one;
  // among them the report takes the one whose data symbol 0 lies nearest its time stamp
  function int match(longint stamp, output int path, output real miss);
    int  found = -1;
    int  after = -1;
    int  next_path;
    real next_miss;
    miss = 1.0e30;
    path = -1;
    foreach (channel.bursts[b]) if (channel.bursts[b].matched > 0) after = b;
    for (int b = after + 1; b < channel.bursts.size(); b++) begin
      real earliest = 1.0e30;
      for (int p = 0; p < settings.paths; p++) begin
        real truth = channel.data_time(channel.bursts[b], p);
        if (truth < earliest) earliest = truth;
      end
      if (earliest > real'(arrival)) break;
      next_miss = nearest_data(channel.bursts[b], stamp, next_path);
      if (next_miss < miss) begin
        miss  = next_miss;
        found = b;
        path  = next_path;
      end
    end
    if (found >= 0 || after + 1 >= channel.bursts.size()) return found;

    // Take the burst in progress for a report that completes before its data symbol 0 and whose
    // stamp lies inside that burst. A unique word matched in its preamble or pull-in puts the stamp
    // more than half a symbol off, so only such a stamp is taken, and it is scored as a chance match.
    begin
      tb_burst burst = channel.bursts[after+1];
      real symbol_samples = burst.sf * channel.chip_period;
      real begun = burst.start + channel.delay[0];
      if (begun > real'(arrival) || real'(stamp) < begun - front_end.dut_offset) return -1;
      next_miss = nearest_data(burst, stamp, next_path);
      if (next_miss <= symbol_samples / 2.0 + 2.0) return -1;
      miss = next_miss;
      path = next_path;
      return after + 1;
    end
  endfunction

  // Code phase off data symbol 0 of the burst, in chips from -P/2 to P/2
  function int phase_off(tb_burst burst, int phase);
    int period = code.period;
    int error = ((phase - int'(burst.data_phase() % period)) % period + period) % period;
    if (error > period / 2) error -= period;
    return error;
  endfunction

  // Samples between the chips that the stamp and the code phase name, nearest path, modulo P
  function real chip_disagreement(tb_burst burst, longint stamp, int phase_error);
    real period_samples = code.period * channel.chip_period;
    real disagreement = 1.0e30;
    for (int p = 0; p < settings.paths; p++) begin
      real error = real'(stamp) - (channel.data_time(
          burst, p
      ) - front_end.dut_offset) - phase_error * channel.chip_period;
      error -= $floor(error / period_samples + 0.5) * period_samples;
      if (tb_channel::magnitude(error) < tb_channel::magnitude(disagreement)) disagreement = error;
    end
    return disagreement;
  endfunction

  // Stamp and code phase must name the same chip on one of the paths, modulo the code period
  function void check_same_chip(string name, real stamp_error, int phase_error, real disagreement);
    tb_log::check(tb_channel::magnitude(disagreement) <= 2.0, $sformatf(
                  "%s: time stamp %.2f samples and code phase %0d chips off name different chips",
                  name,
                  stamp_error,
                  phase_error
                  ));
  endfunction

  // Channel sample, in the DUT's count, at which the burst's last data symbol ends on its last path
  function real burst_end(tb_burst burst);
    real last = -1.0e30;
    for (int p = 0; p < settings.paths; p++) begin
      real ending = channel.end_time(burst, p) - front_end.dut_offset;
      if (ending > last) last = ending;
    end
    return last;
  endfunction

  // A stamp half a symbol or more from data symbol 0 on every path names another symbol, so the
  // unique word was matched where it was not sent. The report is a chance match and not the
  // burst's own. Its frame is tracked at the start of its last data symbol, and only a frame
  // that starts inside the burst is held to the same-chip rule, because after the burst the
  // finger follows noise and not the channel's chip clock.
  function bit chance_match(string name, int b, longint stamp, int phase, int symbols, real miss);
    tb_burst burst = channel.bursts[b];
    real symbol_samples = burst.sf * channel.chip_period;
    int counted = symbols;
    int numbered = 1 << (23 - ($clog2(burst.sf + 1) - 1));
    real frame;
    bit frame_in_burst;
    string place;
    string side;
    if (miss <= symbol_samples / 2.0 + 2.0) return 0;

    // Frame point at the last data symbol, or the last one numbered below 2^(23 - floor(log2 SF))
    if (counted > numbered) counted = numbered;
    frame = real'(stamp) + (counted > 0 ? counted - 1 : 0) * symbol_samples;
    frame_in_burst = frame <= burst_end(burst);
    chance_matches++;
    place = frame_in_burst ? "inside" : "after";
    side = (real'(stamp) < channel.data_time(burst, 0) - front_end.dut_offset) ? "before" : "after";
    tb_log::note($sformatf(
                 "%s: chance match of the unique word, data symbol 0 %.2f symbols %s burst %0d's, frame %s the burst",
                 name,
                 miss / symbol_samples,
                 side,
                 b,
                 place
                 ));
    if (frame_in_burst) begin
      int  phase_error = phase_off(burst, phase);
      real stamp_error = real'(stamp) - (channel.data_time(burst, 0) - front_end.dut_offset);
      check_same_chip(name, stamp_error, phase_error, chip_disagreement(burst, stamp, phase_error));
    end
    return 1;
  endfunction

  // First 16 soft values as bits, with an erasure as '-'
  function string first_decisions();
    string decisions = "";
    foreach (values[k]) begin
      if (k == 16) break;
      decisions = {decisions, (values[k] < 0) ? "1" : (values[k] > 0) ? "0" : "-"};
    end
    return decisions;
  endfunction

  // Boundary checks of a matched report against the bound of its burst
  function void check_boundary(string name, tb_burst burst, int path, longint stamp, int phase,
                               int mask);
    int  fingers = $countones(mask);
    real k = transitions(burst);
    real rho = sinr_sum(fingers, 0, burst.sf);
    real rho_bound = sinr_sum(fingers, 1, burst.sf);
    int  chips = chip_bound(k, rho_bound, burst.sf);
    int  expect_phase = int'(burst.data_phase() % code.period);
    int  phase_error = phase_off(burst, phase);
    real stamp_error = real'(stamp) - (channel.data_time(burst, path) - front_end.dut_offset);
    real disagreement = chip_disagreement(burst, stamp, phase_error);

    // Check a path that comes back moved, because the stamp keeps the frame measured before the
    // fade. A path that fades for good is left unchecked here.
    if (settings.fade_permanent(burst.index)) begin
      tb_log::note($sformatf(
                   "%s: boundary not checked, path gone in a fade, code phase %0d chips and stamp %.2f samples off",
                   name,
                   phase_error,
                   stamp_error
                   ));
      return;
    end
    check_same_chip(name, stamp_error, phase_error, disagreement);

    // Data symbol 0 named on the path that must carry the main finger
    if (settings.main_path >= 0)
      tb_log::check(path == settings.main_path, $sformatf(
                    "%s: time stamp nearest data symbol 0 of path %0d, main path %0d expected",
                    name,
                    path,
                    settings.main_path
                    ));

    // Both within the burst's bound, where one is given
    if (chips >= 0) begin
      tb_log::check(phase_error <= chips && -phase_error <= chips, $sformatf(
                    "%s: code phase %0d at data symbol 0, expected %0d within %0d chips",
                    name,
                    phase,
                    expect_phase,
                    chips
                    ));
      tb_log::check(
          tb_channel::magnitude(stamp_error) <= 2.0 * chips + 2.0, $sformatf(
          "%s: time stamp %.2f samples off, bound %0d samples", name, stamp_error, 2 * chips + 2));
    end
    tb_log::note($sformatf(
                 "%s: boundary K %.1f rho %.3f K rho %.2f, bound %0d chips, code phase %0d chips off, stamp %.2f samples off, %0d fingers, named chips %.2f samples apart",
                 name,
                 k,
                 rho,
                 k * rho,
                 chips,
                 phase_error,
                 stamp_error,
                 fingers,
                 disagreement
                 ));
  endfunction

  function void finish_burst();
    int seq_number = int'(report[0][31:0]);
    int status = int'(report[0][39:32]);
    int trunc = int'(report[0][47:40]);
    int mask = int'(report[0][51:48]);
    int symbols = int'(report[1][31:0]);
    int erased = int'(report[1][63:32]);
    longint stamp = longint'(report[2]);
    int freq = int'(report[3][31:0]);
    int phase = int'(report[3][55:32]);
    int per_symbol = settings.bits_per_symbol();
    int b, path;
    real   miss;
    string name = $sformatf("burst seq %0d", seq_number);
    reports++;
    report_log.push_back((status << 16) | (trunc << 8) | mask);
    history.push_back({report[4], report[3], report[2], report[1], report[0]});
    history_words.push_back(data_words);

    // Fields that are 0 in every report
    tb_log::check(report[0][63:52] == 0 && report[3][63:62] == 0 && report[4][63:16] == 0,
                  $sformatf("%s has reserved report bits set", name));
    tb_log::check(status <= REPORT_LOST, $sformatf("%s has status %0d", name, status));

    // Lost-burst summary
    if (status == REPORT_LOST) begin
      tb_log::check(trunc == TRUNC_LOST, $sformatf(
                    "lost-burst summary with truncation code %0d", trunc));
      tb_log::check(seq_number == next_sequence, $sformatf(
                    "lost-burst summary starts at %0d, expected %0d", seq_number, next_sequence));
      tb_log::check(values.size() == 0 && data_words == 0, "lost-burst summary carries data words");
      tb_log::check(symbols > 0, "lost-burst summary counts no bursts");
      tb_log::check(
          report[1][63:32] == 0 && report[2] == 0 && report[3] == 0 && report[4] == 0 && mask == 0,
          "lost-burst summary has fields other than seq_number and count set");
      tb_log::note($sformatf("lost-burst summary: %0d bursts from seq %0d", symbols, seq_number));
      lost += symbols;
      summaries++;
      next_sequence = seq_number + symbols;
      return;
    end

    // Sequence numbers count hand-offs from 0
    tb_log::check(seq_number == next_sequence, $sformatf("%s, expected seq %0d", name, next_sequence
                  ));
    next_sequence = seq_number + 1;
    last_sequence = seq_number;
    tb_log::check(values.size() == symbols * per_symbol, $sformatf(
                  "%s reports %0d symbols and carries %0d soft values", name, symbols, values.size()
                  ));
    tb_log::check(erased <= symbols, $sformatf(
                  "%s reports %0d erasures of %0d symbols", name, erased, symbols));
    erasures += erased;
    symbols_delivered += symbols;

    // A miss has no data and no measurements, so it cannot be tied to a transmitted burst
    if (status == REPORT_UW_MISS) begin
      uw_misses++;
      false_alarms++;
      tb_log::check(trunc == TRUNC_NONE && symbols == 0 && data_words == 0, $sformatf(
                    "%s: unique-word miss with truncation %0d and %0d symbols", name, trunc, symbols
                    ));
      tb_log::check(report[2] == 0 && report[3] == 0 && report[4] == 0, $sformatf(
                    "%s: unique-word miss with words 2 to 4 not 0", name));
      tb_log::note($sformatf("%s: unique-word miss, no burst of its own", name));
      return;
    end

    tb_log::note($sformatf("%s: frequency word %0d", name, freq));
    if (status == REPORT_COMPLETE) begin
      complete++;
      tb_log::check(trunc == TRUNC_NONE, $sformatf(
                    "%s: complete with truncation code %0d", name, trunc));
      // A burst whose every data symbol fell in a reacquisition gap has no contributing finger
      tb_log::check(mask != 0 || (symbols > 0 && erased == symbols), $sformatf(
                    "%s: complete with no contributing finger", name));
    end else begin
      truncated++;
      tb_log::check(trunc >= TRUNC_OVERFLOW && trunc <= TRUNC_ABORT, $sformatf(
                    "%s: truncated with truncation code %0d", name, trunc));

      // Ended before its unique word or its time stamp: nothing to match
      if (stamp == 0) begin
        false_alarms++;
        tb_log::check(report[3][61:32] == 0, $sformatf(
                      "%s: code phase or fine timing without a time stamp", name));
        if (freq == 0)
          tb_log::check(
              symbols == 0 && data_words == 0 && report[4] == 0, $sformatf(
              "%s: truncated before its unique word with %0d symbols or an SNR", name, symbols));
        tb_log::note($sformatf(
                     "%s: truncated (code %0d) with %0d symbols and no time stamp, no burst of its own",
                     name,
                     trunc,
                     symbols
                     ));
        return;
      end
    end
    if ($countones(mask) > 1) multipath_reports++;
    if (status == REPORT_COMPLETE && settings.min_fingers > 0)
      tb_log::check(
          $countones(mask) >= settings.min_fingers, $sformatf(
          "%s: fingers %b contributed, at least %0d expected", name, mask[3:0], settings.min_fingers
          ));
    if (status == REPORT_COMPLETE && settings.max_fingers > 0)
      tb_log::check(
          $countones(mask) <= settings.max_fingers, $sformatf(
          "%s: fingers %b contributed, at most %0d expected", name, mask[3:0], settings.max_fingers
          ));

    // Match by order and arrival, then check the boundary against the burst's bound
    b = match(stamp, path, miss);
    tb_log::check(
        b >= 0, $sformatf(
        "%s: no transmitted burst after the last matched one has reached data symbol 0", name));
    if (b < 0) begin
      tb_log::note($sformatf(
                   "%s: unmatched, stamp %0d, code phase %0d, %0d symbols, completed at sample %0d",
                   name,
                   stamp,
                   phase,
                   symbols,
                   arrival - front_end.dut_offset
                   ));
      return;
    end
    // Print the decisions of a chance match, so that a frame off by whole symbols shows
    if (chance_match(name, b, stamp, phase, symbols, miss)) begin
      tb_log::note($sformatf("%s: decisions %s, %0d erased", name, first_decisions(), erased));
      return;
    end
    begin
      tb_burst burst = channel.bursts[b];
      int errors = 0;
      int erased_scored = 0;
      int zero = 0;
      int zero_values = 0;
      int scored = 0;
      int fade_decided = 0;
      int back_erased = 0;
      int return_errors = 0;
      int early_errors = 0;
      int gap = gap_start(burst);
      int steady_erased = 0;
      real truth_freq = channel.cycles_per_sample * 4294967296.0;
      real arrived = first_chip(burst);
      burst.matched++;
      burst.seq_number = seq_number;
      burst.delivered  = symbols;
      if (status == REPORT_COMPLETE) burst.complete = 1;
      tb_log::check(burst.matched == 1, $sformatf(
                    "%s: burst %0d reported %0d times", name, b, burst.matched));
      if (status == REPORT_COMPLETE)
        tb_log::check(symbols == burst.data_symbols, $sformatf(
                      "%s: complete with %0d of %0d symbols", name, symbols, burst.data_symbols));
      else
        tb_log::check(symbols < burst.data_symbols, $sformatf(
                      "%s: truncated with %0d of %0d symbols", name, symbols, burst.data_symbols));
      check_boundary(name, burst, path, stamp, phase, mask);
      if (status == REPORT_COMPLETE && guard_watched) check_guard(name, burst, path, seq_number);

      // Check the frequency word within half a bin where Burst report promises it. A burst that
      // began after the channel opened its report had no search on its preamble, so no preamble
      // was counted from the end of a guard and no bound applies.
      if (freq_excused) begin
        freq_unchecked++;
        tb_log::note($sformatf(
                     "%s: frequency word %.3f bins off the channel (%.0f), excused",
                     name,
                     (real'(freq) - truth_freq) / 2097152.0,
                     truth_freq
                     ));
      end else if (opened_before(burst, seq_number)) begin
        freq_unsearched++;
        tb_log::note($sformatf(
                     "%s: frequency word %.3f bins off the channel (%.0f), not checked: the burst was opened at sample %0d, before its first chip at %.0f",
                     name,
                     (real'(freq) - truth_freq) / 2097152.0,
                     truth_freq,
                     start_index[seq_number],
                     arrived
                     ));
      end else begin
        tb_log::check(
            (real'(freq) - truth_freq) <= HALF_BIN && (truth_freq - real'(freq)) <= HALF_BIN,
            $sformatf(
            "%s: frequency word %0d, %.3f bins off the channel (%.0f)",
            name,
            freq,
            (real'(freq) - truth_freq) / 2097152.0,
            truth_freq
            ));
      end

      // Score the decisions of every delivered symbol that the channel carried
      for (int s = 0; s < symbols && s < burst.data_symbols; s++) begin
        bit all_zero = 1;
        bit carried = settings.fade_symbol < 0 || s < settings.fade_symbol;
        int symbol_errors = 0;
        for (int w = 0; w < per_symbol; w++) begin
          int value = values[s*per_symbol+w];
          zero_values += (value == 0);
          if (value != 0) begin
            all_zero = 0;
            if ((value < 0) != burst.data_bit(s, w)) symbol_errors++;
          end
        end
        zero += all_zero;
        if (s < gap) steady_erased += all_zero;
        scored += carried;
        if (settings.move_fade_symbols > 0 && s < settings.move_fade_symbol)
          early_errors += symbol_errors;
        if (carried && returning(b, s)) return_errors += symbol_errors;

        // Name the first wrong symbols with their soft values
        if (carried && symbol_errors > 0 && errors < 8)
          tb_log::note($sformatf(
                       "%s: data symbol %0d has %0d bit errors, values %0d %0d",
                       name,
                       s,
                       symbol_errors,
                       values[s*per_symbol],
                       per_symbol > 1 ? values[s*per_symbol+1] : 0
                       ));
        if (carried)
          case (fade_part(
              b, s
          ))
            FADE_BEFORE: begin
              errors += symbol_errors;
              erased_scored += all_zero;
            end
            FADE_GONE: fade_decided += !all_zero;
            FADE_BACK: begin
              errors += symbol_errors;
              erased_scored += all_zero;
              back_erased += all_zero;
            end
            default:   ;
          endcase
      end
      if (settings.faded(b)) begin
        check_fade(name, b, status, trunc, symbols, fade_decided, back_erased);
        check_return(name, b, return_errors);
      end
      // Require no bit error before a moved fade
      if (settings.move_fade_symbols > 0)
        tb_log::check(early_errors == 0, $sformatf(
                      "%s: %0d bit errors before the fade at data symbol %0d",
                      name,
                      early_errors,
                      settings.move_fade_symbol
                      ));
      if (settings.max_erasures < 0) check_steady(name, burst, seq_number, gap, steady_erased);

      // Check that a zero value marks an erased symbol and nothing else
      tb_log::check(erased == zero, $sformatf(
                    "%s: %0d erasures but %0d all-zero symbols", name, erased, zero));
      tb_log::check(zero_values == zero * per_symbol, $sformatf(
                    "%s: %0d zero values outside the %0d erased symbols",
                    name,
                    zero_values - zero * per_symbol,
                    zero
                    ));
      bits_scored += scored * per_symbol;
      bit_errors += errors;
      erased_bits += erased_scored * per_symbol;
      if (settings.soft_flat > 0.0 && status == REPORT_COMPLETE) check_soft_flat(name, symbols);

      // Print the decisions of a burst with bit errors or zero values beside the bits sent
      if (errors > 0 || zero_values > 0) begin
        string sent = "";
        for (int k = 0; k < 16 && k < burst.data_bits.size(); k++)
        sent = {sent, burst.data_bits[k] ? "1" : "0"};
        tb_log::note($sformatf("%s: decisions %s, sent %s", name, first_decisions(), sent));
      end
      tb_log::note($sformatf(
                   "%s: burst %0d path %0d, status %0d code %0d, %0d symbols, %0d bit errors, %0d all-zero, %0d erased, stamp %0d (%.2f off), fingers %b",
                   name,
                   b,
                   path,
                   status,
                   trunc,
                   symbols,
                   errors,
                   zero,
                   erased,
                   stamp,
                   miss,
                   mask[3:0]
                   ));
    end
  endfunction

  // Sum the soft magnitudes of the first data symbols and of the ones after them
  function void check_soft_flat(string name, int symbols);
    int per_symbol = settings.bits_per_symbol();
    int head = settings.soft_head;
    int tail_end = symbols;
    real head_sum = 0.0;
    real tail_sum = 0.0;
    string shown = "";
    if (settings.soft_tail > 0 && head + settings.soft_tail < tail_end)
      tail_end = head + settings.soft_tail;
    tb_log::check(
        symbols > head, $sformatf(
        "%s: %0d symbols, too few to compare the first %0d with the rest", name, symbols, head));
    if (symbols <= head) return;
    for (int k = 0; k < tail_end * per_symbol; k++) begin
      real magnitude = real'(values[k] < 0 ? -values[k] : values[k]);
      if (k < head * per_symbol) head_sum += magnitude;
      else tail_sum += magnitude;
    end
    for (int k = 0; k < tail_end * per_symbol; k++)
    shown = {shown, $sformatf(" %0d", values[k] < 0 ? -values[k] : values[k])};
    soft_head_sum += head_sum;
    soft_head_count += head * per_symbol;
    soft_tail_sum += tail_sum;
    soft_tail_count += (tail_end - head) * per_symbol;
    tb_log::note($sformatf(
                 "%s: mean soft magnitude %.2f over symbols 0 to %0d, %.2f over %0d to %0d (%s)",
                 name,
                 head_sum / real'(head * per_symbol),
                 head - 1,
                 tail_sum / real'((tail_end - head) * per_symbol),
                 head,
                 tail_end - 1,
                 shown.substr(
                     1, shown.len() - 1
                 )
                 ));
  endfunction

  // Compare the mean soft magnitudes over every complete burst
  function void final_soft_flat();
    real head_mean;
    real tail_mean;
    tb_log::check(soft_head_count > 0 && soft_tail_count > 0,
                  "no complete burst to compare soft magnitudes");
    if (soft_head_count == 0 || soft_tail_count == 0) return;
    head_mean = soft_head_sum / real'(soft_head_count);
    tail_mean = soft_tail_sum / real'(soft_tail_count);
    tb_log::note($sformatf(
                 "scoreboard: mean soft magnitude %.2f over the first %0d data symbols, %.2f after them",
                 head_mean,
                 settings.soft_head,
                 tail_mean
                 ));
    tb_log::check(
        head_mean >= (1.0 - settings.soft_flat) * tail_mean &&
        head_mean <= (1.0 + settings.soft_flat) * tail_mean,
        $sformatf(
        "mean soft magnitude %.2f over the first %0d data symbols against %.2f after them, beyond %.0f%%",
        head_mean,
        settings.soft_head,
        tail_mean,
        100.0 * settings.soft_flat
        ));
  endfunction

  // Part of a faded burst that data symbol s falls in
  typedef enum {
    FADE_BEFORE,
    FADE_LOSING,
    FADE_GONE,
    FADE_RETURNING,
    FADE_BACK
  } fade_part_e;

  function fade_part_e fade_part(int b, int s);
    int first;
    int back;
    if (!settings.faded(b)) return FADE_BEFORE;
    first = settings.fade_at[b];
    back  = first + settings.fade_for[b];
    if (s < first) return FADE_BEFORE;
    if (s < first + settings.fade_allow) return FADE_LOSING;
    if (settings.fade_permanent(b) || s < back) return FADE_GONE;
    if (s < back + settings.return_allow) return FADE_RETURNING;
    return FADE_BACK;
  endfunction

  // Whether data symbol s lies in the return_allow symbols from the return of a faded path
  function bit returning(int b, int s);
    int back;
    if (!settings.faded(b) || settings.fade_permanent(b)) return 1'b0;
    back = settings.fade_at[b] + settings.fade_for[b];
    return s >= back && s < back + settings.return_allow;
  endfunction

  // Require the symbols just after a path returns to be right or erased
  function void check_return(string name, int b, int errors);
    if (settings.fade_permanent(b)) return;
    tb_log::note($sformatf(
                 "%s: %0d bit errors in the %0d data symbols from the path's return",
                 name,
                 errors,
                 settings.return_allow
                 ));
    if (settings.return_errors >= 0)
      tb_log::check(errors <= settings.return_errors, $sformatf(
                    "%s: %0d bit errors in the %0d data symbols from the path's return, at most %0d allowed",
                    name,
                    errors,
                    settings.return_allow,
                    settings.return_errors
                    ));
  endfunction

  // A path that never returns ends its burst by the reacquisition timeout, and one that returns
  // is decided again. No symbol of the gap is decided on noise.
  function void check_fade(string name, int b, int status, int trunc, int symbols, int decided,
                           int back_erased);
    int first = settings.fade_at[b];
    tb_log::check(decided == 0, $sformatf(
                  "%s: %0d symbols decided after the path was gone", name, decided));
    if (settings.fade_permanent(b)) begin
      int longest = first + settings.fade_allow + settings.reacq_timeout + settings.lock_allow;
      tb_log::check(status == REPORT_TRUNCATED && trunc == TRUNC_REACQ, $sformatf(
                    "%s: path gone from data symbol %0d, status %0d code %0d, expected 2 and 2",
                    name,
                    first,
                    status,
                    trunc
                    ));
      tb_log::check(symbols <= longest, $sformatf(
                    "%s: %0d symbols delivered, at most %0d expected after the path went",
                    name,
                    symbols,
                    longest
                    ));
    end else begin
      tb_log::check(status == REPORT_COMPLETE, $sformatf(
                    "%s: path back after its fade, status %0d code %0d", name, status, trunc));
      tb_log::check(back_erased == 0, $sformatf(
                    "%s: %0d symbols erased after the path was back", name, back_erased));
    end
    tb_log::note($sformatf(
                 "%s: fade from data symbol %0d, %0d decided in the gap, %0d erased after it",
                 name,
                 first,
                 decided,
                 back_erased
                 ));
  endfunction

  // First data symbol of a burst that the stimulus takes from a path, or the burst length when
  // nothing does. A path that switches on or drifts is not a gap.
  function int gap_start(tb_burst burst);
    int first = burst.data_symbols;
    if (settings.faded(burst.index) && settings.fade_at[burst.index] < first)
      first = settings.fade_at[burst.index];
    if (settings.fade_symbol >= 0 && settings.fade_symbol < first) first = settings.fade_symbol;
    if (settings.move_fade_symbols > 0 && settings.move_fade_symbol >= 0 &&
        settings.move_fade_symbol < first)
      first = settings.move_fade_symbol;
    for (int p = 0; p < settings.paths; p++)
    if (settings.off_at[p] >= 0 && settings.off_at[p] < first) first = settings.off_at[p];
    return first;
  endfunction

  // Erasures that one reacquisition may give: the counted symbols of REACQ, the lock count's
  // climb on the returned path, up to two REACQ runs of the fade gap after the return (each
  // within half the timeout), and the four symbol starts after the gap ends
  function int reacq_erasures();
    int dwell = settings.lock_dwell > 0 ? settings.lock_dwell : 1;
    return 2 * settings.reacq_timeout + settings.lock_max * dwell + 4;
  endfunction

  // Entries to REACQ in a burst ahead of its first gap symbol
  function int reacq_entries(tb_burst burst, int seq, int gap);
    real gap_time = channel.data_time(burst, 0) + real'(gap) * burst.sf * channel.chip_period;
    int  entries = 0;
    foreach (reacq_seq[k])
    if (reacq_seq[k] == seq && (gap >= burst.data_symbols || real'(reacq_index[k]) < gap_time))
      entries++;
    return entries;
  endfunction

  // Symbols ahead of the stimulus's first gap are erased only in a reacquisition gap
  function void check_steady(string name, tb_burst burst, int seq, int gap, int erased);
    int entries = reacq_entries(burst, seq, gap);
    int allowed = entries * reacq_erasures() + (entries > 0 ? settings.lock_allow : 0);
    string span = "with no fade";
    if (gap < burst.data_symbols) span = $sformatf("before the fade at data symbol %0d", gap);
    tb_log::check(erased <= allowed, $sformatf(
                  "%s: %0d symbols erased %s, %0d entries to REACQ allow %0d",
                  name,
                  erased,
                  span,
                  entries,
                  allowed
                  ));
    if (erased > 0 || entries > 0)
      tb_log::note($sformatf(
                   "%s: %0d symbols erased %s, %0d entries to REACQ allow %0d",
                   name,
                   erased,
                   span,
                   entries,
                   allowed
                   ));
  endfunction

  // Carried data symbols of a burst that its report left out, all of them without a report. A
  // burst that fades for good ends by the timeout, so it is left out.
  function int undelivered(tb_burst burst);
    int carried = burst.data_symbols;
    if (settings.fade_permanent(burst.index)) return 0;
    if (settings.fade_symbol >= 0 && settings.fade_symbol < carried) carried = settings.fade_symbol;
    if (burst.matched == 0) return carried;
    return burst.delivered < carried ? carried - burst.delivered : 0;
  endfunction

  // Symbols of a burst whose report has not come yet
  function int open_symbols();
    return values.size() / settings.bits_per_symbol();
  endfunction

  // Account for every transmitted burst at the end; a burst still open in the DUT may stop the stream
  function void final_checks(int first_burst, int last_burst, bit open);
    int unmatched = 0;
    int incomplete = 0;
    if (open && mid_burst())
      tb_log::note($sformatf("stream stops inside the open burst (%0d data words)", data_words));
    else
      tb_log::check(!mid_burst(), $sformatf(
                    "stream stopped inside a burst (%0d data words, %0d report words)",
                    data_words,
                    report_count
                    ));
    for (int b = first_burst; b <= last_burst && b < channel.bursts.size(); b++)
    undelivered_bits += undelivered(channel.bursts[b]) * settings.bits_per_symbol();
    for (int b = first_burst; b <= last_burst && b < channel.bursts.size(); b++)
    if (channel.bursts[b].matched == 0) begin
      unmatched++;
      tb_log::note($sformatf("burst %0d has no report of its own", b));
    end else if (!channel.bursts[b].complete && !settings.fade_permanent(b)) begin
      incomplete++;
      tb_log::note($sformatf("burst %0d was not delivered complete", b));
    end
    if (!settings.allow_uw_miss)
      tb_log::check(
          unmatched <= lost, $sformatf(
          "%0d transmitted bursts unaccounted for, %0d lost bursts summarized", unmatched, lost));
    if (!settings.allow_truncation)
      tb_log::check(
          incomplete == 0, $sformatf(
          "%0d transmitted bursts truncated on a channel that should deliver them whole", incomplete
          ));
    if (settings.soft_flat > 0.0) final_soft_flat();
    tb_log::check(bit_errors <= settings.max_errors, $sformatf(
                  "%0d bit errors in %0d bits, at most %0d allowed",
                  bit_errors,
                  bits_scored,
                  settings.max_errors
                  ));
    tb_log::note($sformatf(
                 "scoreboard: %0d reports, %0d complete, %0d truncated, %0d UW misses, %0d lost, %0d false alarms, %0d bit errors in %0d bits, %0d erased bits, %0d undelivered bits, %0d chance matches",
                 reports,
                 complete,
                 truncated,
                 uw_misses,
                 lost,
                 false_alarms,
                 bit_errors,
                 bits_scored,
                 erased_bits,
                 undelivered_bits,
                 chance_matches
                 ));
    if (freq_unsearched > 0)
      tb_log::note($sformatf(
                   "scoreboard: %0d frequency words not checked, their bursts began after the hand-off that opened their report",
                   freq_unsearched
                   ));
  endfunction
endclass
