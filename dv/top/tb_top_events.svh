// Directed event tests, included in tb_top

localparam int ENABLE_READ_DELAY = 2;
localparam int DISABLE_IDLE_DELAY = 4;

string event_name = "";
bit event_polling = 0;
int verify_visits = 0;
longint verify_entry = 0;
longint longest_verify = 0;

// Lay out the bursts, with an inverted unique word first in the decoy test
function automatic void plan_event();
  logic [127:0] pattern = settings.uw_pattern;
  void'($value$plusargs("event=%s", event_name));
  if (event_name != "decoy") begin
    plan(settings.bursts, settings.later_data);
    return;
  end
  settings.uw_pattern = ~pattern;
  channel.add(transmitter.make(0, 1), settings.first_gap_chips);
  settings.uw_pattern = pattern;

  // Leave the decoy's unique-word timeout before the real burst
  channel.add(transmitter.make(1, settings.data_symbols),
              settings.gap_chips + settings.uw_timeout * settings.sf);
  channel.total_samples += 4096 + 2 * settings.sf;
endfunction

// Sort a directed configuration into the classes of the random draw
function automatic void sample_directed_config();
  tb_random probe = new(settings);
  real acq_point = probe.acquisition_point() + tb_random::ACQ_LOSS_DB;
  real ber_point = tb_random::ebn0_for_ber(
      1.0e-3, settings.dqpsk
  ) - tb_random::db(
      real'(settings.sf) / settings.bits_per_symbol()
  ) + tb_random::BER_LOSS_DB;
  probe.data_first = settings.data_symbols;
  probe.data_later = settings.later_data;
  if (settings.preamble_symbols == 1 && settings.lead_chips == 0
      && settings.formula_chips() < settings.sf)
    probe.preamble_kind = "one symbol, longer than the formula";
  else probe.preamble_kind = settings.exact_preamble ? "formula" : "formula plus margin";
  probe.margin_db = settings.snr_db - (acq_point > ber_point ? acq_point : ber_point);
  coverage.sample_config(settings, probe);
endfunction

// Poll STATUS for the state cover points and the longest stay in VERIFY
task automatic poll_channel();
  logic [31:0] value;
  int previous = -1;
  while (event_polling) begin
    int state;
    registers.read_stat(REG_STATUS, value);
    state = int'(value[2:0]);
    coverage.sample_state(previous, state);
    if (state == int'(STATE_VERIFY) && previous != int'(STATE_VERIFY)) begin
      verify_visits++;
      verify_entry = front_end.next_index;
    end
    if (state != int'(STATE_VERIFY) && previous == int'(STATE_VERIFY)
        && front_end.next_index - verify_entry > longest_verify)
      longest_verify = front_end.next_index - verify_entry;
    previous = state;
    wait_cycles(4);
  end
endtask

task automatic start_polling();
  event_polling = 1;
  fork
    poll_channel();
    watch_reports();
  join_none
endtask

task automatic stop_polling();
  event_polling = 0;
  wait_cycles(16);
  watch_pending_reports();
endtask

// Report fields
function automatic logic [63:0] report_word(int index, int word);
  return scoreboard.history[index][STREAM_BITS*word+:STREAM_BITS];
endfunction

function automatic int report_status(int index);
  logic [STREAM_BITS-1:0] word = report_word(index, 0);
  return int'(word[39:32]);
endfunction

function automatic int report_code(int index);
  logic [STREAM_BITS-1:0] word = report_word(index, 0);
  return int'(word[47:40]);
endfunction

function automatic int report_sequence(int index);
  logic [STREAM_BITS-1:0] word = report_word(index, 0);
  return int'(word[31:0]);
endfunction

function automatic int report_symbols(int index);
  logic [STREAM_BITS-1:0] word = report_word(index, 1);
  return int'(word[31:0]);
endfunction

// Find the report of a sequence number, -1 when there is none
function automatic int find_report(int sequence_number, int first);
  for (int i = first; i < scoreboard.history.size(); i++)
  if (report_status(i) != REPORT_LOST && report_sequence(i) == sequence_number) return i;
  return -1;
endfunction

function automatic int burst_report(int burst, int first = 0);
  if (channel.bursts[burst].matched == 0) return -1;
  return find_report(channel.bursts[burst].seq_number, first);
endfunction

task automatic expect_irq(int bit_index, string name);
  logic [31:0] value;
  registers.read_stat(REG_IRQ_STATUS, value);
  tb_log::check(value[bit_index], $sformatf("IRQ_STATUS.%s not set", name));
endtask

task automatic finish_bursts(int first_burst);
  bit open;
  drain(first_burst);
  stop_polling();
  read_open(open);
  scoreboard.final_checks(first_burst, channel.bursts.size() - 1, open);
  check_statistics(open);
endtask

task automatic expect_complete(int burst);
  tb_log::check(channel.bursts[burst].matched == 1 && channel.bursts[burst].complete, $sformatf(
                "burst %0d not delivered complete after the event", burst));
endtask

// Dwell tree of four or more levels
task automatic event_levels();
  tb_log::check(settings.levels >= 4, $sformatf("%0d levels, the test needs 4 to 8", settings.levels
                ));
  start_traffic(settings.data_symbols);
  finish_bursts(0);
  tb_log::check(verify_visits > 0, "VERIFY never seen with a dwell tree of 4 or more levels");
  for (int b = 0; b < channel.bursts.size(); b++) expect_complete(b);
  tb_log::note($sformatf(
               "levels: %0d visits to VERIFY, longest %0d samples", verify_visits, longest_verify));
endtask

// Chip rate of exactly -200 ppm
task automatic event_ppm();
  int slid = 0;
  start_traffic(settings.data_symbols);
  finish_bursts(0);
  for (int b = 0; b < channel.bursts.size(); b++) begin
    tb_burst item = channel.bursts[b];
    real first = channel.data_time(
        item, 0
    ) - settings.uw_length * settings.sf * channel.chip_period;
    real last = channel.data_time(item, 0) + item.data_symbols * settings.sf * channel.chip_period;
    real slips = (last - first) * (settings.ppm < 0.0 ? -settings.ppm : settings.ppm) * 1.0e-6;
    expect_complete(b);
    if (item.complete && slips >= 1.0) begin
      slid++;
      coverage.sample_event(
          settings.ppm > 0.0 ? tb_coverage::EVENT_SKIP_MID_DWELL
                                               : tb_coverage::EVENT_REPEAT_MID_DWELL);
    end
  end
  tb_log::check(slid > 0, "no delivered burst was long enough to slide by a whole sample");
endtask

// CTRL.ENABLE cleared halfway through burst 0's data with an update pending
task automatic event_abort();
  logic [31:0] value;
  bit in_burst;
  int index;
  longint halfway = longint'(channel.data_time(
      channel.bursts[0], 0
  ) + settings.data_symbols * settings.sf);
  settings.allow_truncation = 1;
  start_traffic(settings.data_symbols);

  // Abort halfway through the data, or a set number of cycles after the unique word
  if (settings.abort_after_uw >= 0) begin
    while (!dut.burst_event.uw_found) wait_cycles(1);
    wait_cycles(settings.abort_after_uw);
    tb_log::note($sformatf(
                 "aborting %0d cycles after uw_found at sample %0d",
                 settings.abort_after_uw,
                 front_end.next_index
                 ));
  end else begin
    wait_sample(halfway);
  end
  registers.read_stat(REG_STATUS, value);
  in_burst = value[STATUS_IN_BURST];
  tb_log::check(in_burst, "burst 0 not in progress when the channel is disabled");

  // Request the next burst's length, then abort
  apb.write_ok(REG_DATA_SYMBOLS, 32'(settings.later_data));
  apb.write_ok(REG_UPDATE, 32'h1 << UPDATE_REQUEST);
  registers.read_stat(REG_STATUS, value);
  tb_log::check(value[STATUS_UPDATE_PENDING], "update requested inside the burst is not pending");
  apb.write_ok(REG_CTRL, 32'h0);
  registers.read_stat(REG_STATUS, value);
  tb_log::check(!value[STATUS_UPDATE_PENDING], "pending set not applied after the abort");
  wait_cycles(8);
  registers.read_stat(REG_STATUS, value);
  tb_log::check(value[2:0] == STATE_IDLE && !value[STATUS_IN_BURST], $sformatf(
                "STATUS 0x%04h after the abort, expected IDLE outside a burst", value[15:0]));
  if (in_burst) coverage.sample_event(tb_coverage::EVENT_ABORT_IN_BURST);

  // Enable again only once the filter no longer holds the rest of burst 0, which the search would
  // otherwise hand off as a burst of its own
  wait_sample(end_sample(0) + 4 * settings.filter_chips());
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_ENABLE);
  tb_log::note($sformatf(
               "channel disabled at sample %0d, enabled again at %0d", halfway, front_end.next_index
               ));
  finish_bursts(0);

  // Expect the aborted report, then the next burst whole at the new length
  index = burst_report(0);
  tb_log::check(index >= 0, "burst 0 has no report after the abort");
  if (index >= 0) begin
    tb_log::check(report_status(index) == REPORT_TRUNCATED && report_code(index) == TRUNC_ABORT,
                  $sformatf(
                  "burst 0 report status %0d code %0d, expected 2 and 3",
                  report_status(
                      index
                  ),
                  report_code(
                      index
                  )
                  ));
    // An abort right after the unique word can come before data symbol 0 is decided
    tb_log::check(
        (report_symbols(index) > 0 || settings.abort_after_uw >= 0) &&
        report_symbols(index) < settings.data_symbols, $sformatf(
        "aborted burst reports %0d of %0d symbols", report_symbols(index), settings.data_symbols));
  end
  expect_irq(IRQ_TRUNCATED, "TRUNCATED");
  for (int b = 1; b < channel.bursts.size(); b++) expect_complete(b);
endtask

// Smallest distance between the unique word and a window of the decoy's own bits
function automatic int decoy_distance();
  int bits = settings.uw_bits();
  int step = settings.bits_per_symbol();
  bit stream[$];
  int smallest = bits;
  for (int i = 0; i < bits; i++) stream.push_back(1'b0);
  foreach (channel.bursts[0].uw_bits[i]) stream.push_back(channel.bursts[0].uw_bits[i]);
  foreach (channel.bursts[0].data_bits[i]) stream.push_back(channel.bursts[0].data_bits[i]);
  for (int start = 0; start + bits <= stream.size(); start += step) begin
    int distance = 0;
    for (int i = 0; i < bits; i++) distance += (stream[start+i] != settings.uw_pattern[i]);
    if (distance < smallest) smallest = distance;
  end
  return smallest;
endfunction

// Decoy with an inverted unique word, then a real burst
task automatic event_decoy();
  int distance = decoy_distance();
  int unmatched = 0;
  int real_index;
  tb_log::check(distance > settings.uw_max_err, $sformatf(
                "decoy holds the unique word within %0d errors", distance));
  start_traffic(settings.data_symbols);
  finish_bursts(1);
  tb_log::check(channel.bursts[0].matched == 0,
                "decoy burst with an inverted unique word delivered");
  if (channel.bursts[0].matched == 0) coverage.sample_event(tb_coverage::EVENT_DECOY_BURST);
  expect_complete(1);
  real_index = burst_report(1);
  foreach (scoreboard.history[i]) begin
    if (i == real_index) continue;
    unmatched++;
    tb_log::check((report_status(i) == REPORT_UW_MISS && report_code(i
                  ) == TRUNC_NONE) || (report_status(i) == REPORT_TRUNCATED && report_code(i
                  ) == TRUNC_REACQ), $sformatf(
                  "decoy report status %0d code %0d, expected a unique-word miss or code 2",
                  report_status(
                      i
                  ),
                  report_code(
                      i
                  )
                  ));
    tb_log::check(report_symbols(i) == 0 && scoreboard.history_words[i] == 0, $sformatf(
                  "decoy report with %0d symbols", report_symbols(i)));
    tb_log::check(report_word(i, 2) == 0 && report_word(i, 3) == 0 && report_word(i, 4) == 0,
                  "decoy report before a unique word has words 2 to 4 set");
    expect_irq(report_status(i) == REPORT_UW_MISS ? IRQ_UW_MISS : IRQ_TRUNCATED, report_status(i
               ) == REPORT_UW_MISS ? "UW_MISS" : "TRUNCATED");
  end
  tb_log::check(unmatched <= 1, $sformatf("%0d reports besides the real burst's", unmatched));
  tb_log::note($sformatf("decoy: distance %0d, %0d reports of its own", distance, unmatched));
endtask

// Data words a burst of this length fills
function automatic int burst_words(int symbols);
  return (symbols * settings.bits_per_symbol() + KEEP_BITS - 1) / KEEP_BITS;
endfunction

// Sink stalled until a sample, then released
task automatic stall_until(longint index);
  longint from = cycle;
  sink.stalled = 1;
  wait_sample(index);
  sink.stalled = 0;
  tb_log::note($sformatf(
               "sink released at sample %0d after %0d cycles", front_end.next_index, cycle - from));
  if (cycle - from >= 20000) coverage.sample_event(tb_coverage::EVENT_LONG_STALL);
endtask

// Check burst 0's overflow report against DROPPED_WORDS
task automatic expect_overflow();
  logic [31:0] dropped;
  int index = burst_report(0);
  int words;
  registers.read_stat(REG_STAT_DROPPED_WORDS, dropped);
  if (dropped > 0) coverage.sample_event(tb_coverage::EVENT_FIFO_FULL);
  tb_log::check(index >= 0, "burst 0 has no report after the overflow");
  if (index < 0) return;
  words = scoreboard.history_words[index];
  tb_log::check(report_status(index) == REPORT_TRUNCATED && report_code(index) == TRUNC_OVERFLOW,
                $sformatf(
                "burst 0 report status %0d code %0d, expected 2 and 1",
                report_status(
                    index
                ),
                report_code(
                    index
                )
                ));
  tb_log::check(words >= FIFO_WORDS - REPORT_WORDS, $sformatf(
                "%0d data words before the overflow, the FIFO holds %0d besides the report",
                words,
                FIFO_WORDS - REPORT_WORDS
                ));
  tb_log::check(
      report_symbols(index) * settings.bits_per_symbol() == words * KEEP_BITS, $sformatf(
      "overflow report counts %0d symbols in %0d whole data words", report_symbols(index), words));
  tb_log::check(dropped == burst_words(settings.data_symbols) - words, $sformatf(
                "DROPPED_WORDS %0d, the burst has %0d words and %0d were delivered",
                dropped,
                burst_words(
                    settings.data_symbols
                ),
                words
                ));
  expect_irq(IRQ_OVERFLOW, "OVERFLOW");
  expect_irq(IRQ_TRUNCATED, "TRUNCATED");
  tb_log::note($sformatf("overflow: %0d words delivered, %0d dropped", words, dropped));
endtask

// Sink stalled over burst 0 until the FIFO overflows
task automatic event_overflow();
  tb_log::check(burst_words(settings.data_symbols) > FIFO_WORDS,
                "burst too short to fill the FIFO");
  settings.allow_truncation = 1;
  sink.stalled = 1;
  start_traffic(settings.data_symbols);
  stall_until(end_sample(0) + 1024);
  finish_bursts(0);
  expect_overflow();
  for (int b = 1; b < channel.bursts.size(); b++) expect_complete(b);
endtask

// Sink stalled over bursts 0 and 1, so burst 1 finds no report room
task automatic event_lost();
  logic [31:0] value;
  int summary = -1;
  int last_index;
  tb_log::check(channel.bursts.size() == 3, "the lost-burst test needs three bursts");
  settings.allow_truncation = 1;
  sink.stalled = 1;
  start_traffic(settings.data_symbols);
  stall_until(end_sample(1) + 1024);
  finish_bursts(0);
  expect_overflow();
  foreach (scoreboard.history[i]) if (report_status(i) == REPORT_LOST) summary = i;
  tb_log::check(summary >= 0, "no lost-burst summary");
  tb_log::check(channel.bursts[1].matched == 0, "burst 1 was delivered from a full FIFO");
  if (summary >= 0 && channel.bursts[0].matched > 0) begin
    tb_log::check(report_code(summary) == TRUNC_LOST, $sformatf(
                  "summary with code %0d", report_code(summary)));
    tb_log::check(report_sequence(summary) == channel.bursts[0].seq_number + 1, $sformatf(
                  "summary starts at seq %0d, burst 0 was %0d",
                  report_sequence(
                      summary
                  ),
                  channel.bursts[0].seq_number
                  ));
    tb_log::check(report_symbols(summary) == 1, $sformatf(
                  "summary counts %0d lost bursts", report_symbols(summary)));
    last_index = burst_report(2);
    tb_log::check(last_index > summary, "burst 2 reported before the summary");
    coverage.sample_event(tb_coverage::EVENT_LOST_BURST);
  end
  registers.read_stat(REG_STAT_LOST_BURSTS, value);
  tb_log::check(value == 1, $sformatf("LOST_BURSTS %0d, expected 1", value));
  expect_irq(IRQ_LOST_BURST, "LOST_BURST");

  // A lost burst's end sets no other interrupt
  registers.read_stat(REG_IRQ_STATUS, value);
  tb_log::check(!value[IRQ_UW_MISS], "IRQ_STATUS.UW_MISS set by the lost burst");
  expect_complete(2);
endtask

// Reset between bursts 0 and 1
task automatic event_reset_between();
  logic [31:0] value;
  bit was_in_burst;
  start_traffic(settings.data_symbols);
  while (channel.bursts[0].matched == 0 && !front_end.done) wait_cycles(64);
  expect_complete(0);
  wait_sample(end_sample(0) + 512);
  registers.read_stat(REG_STATUS, value);
  was_in_burst = value[STATUS_IN_BURST];
  tb_log::check(!was_in_burst && value[2:0] == STATE_SEARCH, $sformatf(
                "STATUS 0x%04h between the bursts, expected SEARCH outside a burst", value[15:0]));
  tb_log::note($sformatf("reset at sample %0d between bursts", front_end.next_index));

  // Hold reset for five cycles with an APB setup phase in the last one
  apb.bus.get();
  @(posedge clk);
  rst_n <= 1'b0;
  for (int held = 0; held < 4; held++) begin
    @(posedge clk);
    if (held > 0) check_reset_outputs();
  end
  apb_bus.psel <= 1'b1;
  apb_bus.penable <= 1'b0;
  apb_bus.pwrite <= 1'b0;
  apb_bus.paddr <= REG_ID;
  @(posedge clk);
  check_reset_outputs();
  rst_n <= 1'b1;
  apb_bus.penable <= 1'b1;
  @(posedge clk);
  tb_log::check(samples.valid === 1'b1, "no sample in the first cycle after reset");
  for (int waited = 0; waited < 1 && apb_bus.pready !== 1'b1; waited++) @(posedge clk);
  tb_log::check(apb_bus.pready === 1'b1 && apb_bus.pslverr === 1'b0,
                "access in the first cycle after reset not completed");
  tb_log::check(apb_bus.prdata === ID_VALUE, $sformatf("ID read 0x%08h after reset", apb_bus.prdata
                ));
  coverage.sample_event(tb_coverage::EVENT_RESET_FIRST_CYCLE);
  if (!was_in_burst) coverage.sample_event(tb_coverage::EVENT_RESET_BETWEEN_BURSTS);
  apb.idle();
  apb.bus.put();

  // Expect every register at its reset value and an empty stream
  watch_pending_reports();
  reset_bookkeeping();
  tb_log::check(irq === 1'b0 && stream.tvalid === 1'b0, "o_irq or o_tvalid high after reset");
  expect_value(REG_CTRL, 0, "CTRL");
  expect_value(REG_IRQ_STATUS, 0, "IRQ_STATUS");
  expect_value(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
  expect_value(REG_BURST_SEQ, 0, "BURST_SEQ");
  expect_value(REG_FREQ, 0, "FREQ");
  expect_value(REG_SF, 16, "SF");
  expect_value(REG_ACQ, 32'h0401_0010, "ACQ");
  expect_value(REG_UW, 32'h0100_0220, "UW");
  expect_value(REG_DATA_SYMBOLS, 256, "DATA_SYMBOLS");
  expect_value(REG_UW_PATTERN_0, 0, "UW_PATTERN_0");
  for (int s = 0; s < 10; s++)
    expect_value(REG_STAT_HANDOFFS + 12'(4 * s), 0, $sformatf("statistics counter %0d", s));
  registers.read_stat(REG_STATUS, value);
  tb_log::check(value[15:0] == 0, $sformatf("STATUS 0x%04h after reset", value[15:0]));
  tb_log::check(stream.tvalid === 1'b0, "o_tvalid high after reset with no burst");

  // Start again and expect burst 1 as sequence 0
  registers.configure_and_enable(code, settings.data_symbols);
  tb_log::check(front_end.dut_offset > 0, "sample count did not restart");
  finish_bursts(1);
  expect_complete(1);
  tb_log::check(channel.bursts[1].seq_number == 0, $sformatf(
                "burst 1 has seq %0d after the reset, expected 0", channel.bursts[1].seq_number));
endtask

// Verification levels at the tightest queue timing
task automatic event_reload();
  logic [31:0] value;
  longint reload_samples = tb_settings::LONG_START_SAMPLES;
  start_traffic(settings.data_symbols);
  finish_bursts(0);
  for (int b = 0; b < channel.bursts.size(); b++) expect_complete(b);
  registers.read_stat(REG_STAT_FALSE_ALARMS, value);
  tb_log::check(value == 0, $sformatf("%0d candidates failed verification", value));
  tb_log::note($sformatf(
               "reload: %0d visits to VERIFY, longest %0d samples", verify_visits, longest_verify));
  tb_log::check(longest_verify >= reload_samples, $sformatf(
                "longest stay in VERIFY %0d samples, a level placed from idle takes the long start of %0d",
                longest_verify,
                reload_samples
                ));
endtask

// Preamble of one symbol that holds the whole formula
task automatic event_one_symbol();
  tb_log::check(
      settings.preamble_symbols == 1 && settings.lead_chips == 0, $sformatf(
      "preamble of %0d chips, the test needs exactly one symbol", settings.preamble_chips()));
  tb_log::check(settings.formula_chips() < settings.sf, $sformatf(
                "formula of %0d chips does not fit in one symbol of %0d chips",
                settings.formula_chips(),
                settings.sf
                ));
  start_traffic(settings.data_symbols);
  finish_bursts(0);
  for (int b = 0; b < channel.bursts.size(); b++) expect_complete(b);
endtask

// Every path fades for good inside burst 0's data, so its reacquisition runs out
task automatic event_reacq_timeout();
  logic [31:0] value;
  int index;
  tb_log::check(settings.fade_symbol > 0 && settings.fade_symbol < settings.data_symbols,
                "the test needs +fade inside the data");
  settings.allow_truncation = 1;
  start_traffic(settings.data_symbols);
  finish_bursts(0);
  index = burst_report(0);
  tb_log::check(index >= 0, "burst 0 has no report after the fade");
  if (index >= 0) begin
    logic [STREAM_BITS-1:0] counts = report_word(index, 1);
    int symbols = int'(counts[31:0]);
    int erased = int'(counts[63:32]);
    tb_log::check(report_status(index) == REPORT_TRUNCATED && report_code(index) == TRUNC_REACQ,
                  $sformatf(
                  "burst 0 report status %0d code %0d, expected 2 and 2",
                  report_status(
                      index
                  ),
                  report_code(
                      index
                  )
                  ));
    tb_log::check(symbols >= settings.fade_symbol && symbols < settings.data_symbols, $sformatf(
                  "burst 0 reports %0d symbols, it faded at data symbol %0d of %0d",
                  symbols,
                  settings.fade_symbol,
                  settings.data_symbols
                  ));
    // The timeout does not count symbols in which a finger is locked, and those are erased too
    tb_log::check(erased > 0 && erased <= settings.reacq_timeout + settings.lock_allow, $sformatf(
                  "burst 0 reports %0d erasures, expected 1 to REACQ.TIMEOUT (%0d) + %0d",
                  erased,
                  settings.reacq_timeout,
                  settings.lock_allow
                  ));
    tb_log::note($sformatf(
                 "reacquisition timeout: %0d symbols delivered, %0d erased, faded at data symbol %0d",
                 symbols,
                 erased,
                 settings.fade_symbol
                 ));
  end
  registers.read_stat(REG_STAT_REACQS, value);
  tb_log::check(value > 0, "no entry to REACQ counted");
  registers.read_stat(REG_STAT_LOCK_LOSSES, value);
  tb_log::check(value > 0, "no loss of lock counted");
  expect_irq(IRQ_TRUNCATED, "TRUNCATED");
endtask

// Write CTRL, wait offset cycles, then read STATUS back to back until STATE reads want. The
// delays count from the edge that ends the write's access phase to the start of a read's access
// phase: first_seen for the first read that shows want, last_other for the last one that does not.
task automatic time_ctrl_write(bit enable, int offset, int want, output int first_seen,
                               output int last_other);
  logic [31:0] value;
  longint written;
  first_seen = -1;
  last_other = -1;
  apb.write_ok(REG_CTRL, enable ? 32'h1 << CTRL_ENABLE : 32'h0);
  written = cycle;
  wait_cycles(offset);
  for (int r = 0; r < 64 && first_seen < 0; r++) begin
    int delay = int'(cycle - written) + 2;
    registers.read_stat(REG_STATUS, value);
    if (int'(value[2:0]) == want) first_seen = delay;
    else last_other = delay;
  end
endtask

// Enable from IDLE; expect SEARCH on the first read
task automatic timed_enable(int offset);
  int first_seen, last_other;
  time_ctrl_write(1, offset, STATE_SEARCH, first_seen, last_other);
  tb_log::check(first_seen == offset + ENABLE_READ_DELAY && last_other < 0, $sformatf(
                "enable: SEARCH first read at a delay of %0d cycles, last other state at %0d",
                first_seen,
                last_other
                ));
endtask

// Disable in the state just read; expect IDLE from DISABLE_IDLE_DELAY on
task automatic timed_disable(int state, int offset, ref int longest[int], ref int trials[int]);
  int first_seen, last_other;
  time_ctrl_write(0, offset, STATE_IDLE, first_seen, last_other);
  tb_log::check(first_seen >= 0 && last_other < DISABLE_IDLE_DELAY, $sformatf(
                "disable in state %0d: IDLE first read at a delay of %0d cycles, last other state at %0d, expected IDLE from %0d",
                state,
                first_seen,
                last_other,
                DISABLE_IDLE_DELAY
                ));
  tb_log::note($sformatf(
               "disable in state %0d, offset %0d: last other state read at %0d cycles, first IDLE at %0d",
               state,
               offset,
               last_other,
               first_seen
               ));
  if (!longest.exists(state) || last_other + 1 > longest[state]) longest[state] = last_other + 1;
  trials[state] = trials.exists(state) ? trials[state] + 1 : 1;
endtask

// Latency of STATUS.STATE after CTRL.ENABLE writes, disabling in every state the bursts reach
task automatic event_enable_latency();
  logic [31:0] value;
  int first_seen, last_other;
  int longest[int];
  int trials[int];
  int previous = -1;
  int wanted[$] = '{STATE_VERIFY, STATE_HANDOFF, STATE_TRACK, STATE_REACQ};
  settings.allow_truncation = 1;
  settings.allow_uw_miss = 1;

  // Stop the shared poll, so that the reads below follow the writes back to back
  event_polling = 0;
  wait_cycles(16);

  // Disable in IDLE, then enable and disable without samples
  registers.configure_and_enable(code, settings.data_symbols);
  time_ctrl_write(0, 0, STATE_IDLE, first_seen, last_other);
  for (int k = 0; k < 4; k++) begin
    time_ctrl_write(0, k, STATE_IDLE, first_seen, last_other);
    tb_log::check(first_seen == k + 2 && last_other < 0, "disable in IDLE left IDLE");
    timed_enable(k);
    timed_disable(STATE_SEARCH, k, longest, trials);
  end
  timed_enable(0);
  front_end.paused = 0;
  tb_log::note("channel enabled, samples flowing");

  // Disable in VERIFY, HANDOFF, TRACK and REACQ as each is read, and enable again at once
  while (!front_end.done && wanted.size() > 0) begin
    int state;
    registers.read_stat(REG_STATUS, value);
    state = int'(value[2:0]);
    coverage.sample_state(previous, state);
    previous = state;
    if (state != wanted[0]) continue;
    timed_disable(state, trials.exists(state) ? trials[state] % 4 : 0, longest, trials);
    if (trials[state] == 4) void'(wanted.pop_front());
    timed_enable(0);
    previous = STATE_SEARCH;
  end

  // Let the rest of the bursts through
  while (!front_end.done) wait_cycles(256);
  finish_bursts(0);
  foreach (longest[state])
    tb_log::note($sformatf(
                 "latency: disable in state %0d, %0d trials, IDLE read from %0d cycles after the write",
                 state,
                 trials[state],
                 longest[state]
                 ));
  tb_log::check(trials.exists(STATE_SEARCH) && trials.exists(STATE_VERIFY) && trials.exists(
                STATE_HANDOFF) && trials.exists(STATE_TRACK),
                "SEARCH, VERIFY, HANDOFF or TRACK never disabled");
  if (!trials.exists(STATE_REACQ)) tb_log::note("REACQ was not reached for a disable");
endtask

// Channel enabled after power-up before any sample, samples from 100 to 500 cycles later
task automatic event_early_enable();
  int idle_cycles = $urandom_range(500, 100);
  registers.configure_and_enable(code, settings.data_symbols);
  wait_cycles(idle_cycles);
  front_end.paused = 0;
  tb_log::note($sformatf(
               "early enable: channel enabled %0d cycles before the first sample", idle_cycles));
  finish_bursts(0);
  for (int b = 0; b < channel.bursts.size(); b++) expect_complete(b);
endtask

// Reset after burst 0 with no samples, then a new ACQ.SEGMENTS and the enable before the samples
task automatic event_reset_segments();
  int later_segments = 1;
  int idle_cycles = $urandom_range(500, 100);
  void'($value$plusargs("later_segments=%d", later_segments));
  start_traffic(settings.data_symbols);
  while (channel.bursts[0].matched == 0 && !front_end.done) wait_cycles(64);
  expect_complete(0);
  wait_sample(end_sample(0) + 4096);
  front_end.paused = 1;
  wait_cycles(64);
  tb_log::note($sformatf(
               "reset at sample %0d with the samples stopped, ACQ.SEGMENTS %0d to %0d",
               front_end.next_index,
               settings.segments,
               later_segments
               ));
  apb.bus.get();
  reset_dut(4);
  @(posedge clk);
  apb.bus.put();
  watch_pending_reports();
  reset_bookkeeping();
  settings.segments = later_segments;
  registers.configure_and_enable(code, settings.data_symbols);
  wait_cycles(idle_cycles);
  front_end.paused = 0;
  tb_log::note($sformatf("samples again %0d cycles after the enable", idle_cycles));
  finish_bursts(1);
  for (int b = 1; b < channel.bursts.size(); b++) expect_complete(b);
endtask

// Reset held low for exactly one rising edge, with no access in progress
task automatic reset_one_edge(string where);
  logic [31:0] value;
  tb_log::note($sformatf("one-edge reset %s at sample %0d", where, front_end.next_index));
  apb.bus.get();
  @(posedge clk);
  rst_n <= 1'b0;
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  apb.bus.put();
  watch_pending_reports();
  reset_bookkeeping();
  registers.read_stat(REG_STATUS, value);
  tb_log::check(value[15:0] == 0, $sformatf(
                "STATUS 0x%04h after the one-edge reset %s", value[15:0], where));
  expect_value(REG_CTRL, 0, "CTRL");
  expect_value(REG_DATA_SYMBOLS, 256, "DATA_SYMBOLS");
endtask

// Wait for a channel state, polling STATUS
task automatic wait_state(int state, string name);
  logic [31:0] value;
  do begin
    wait_cycles(4);
    registers.read_stat(REG_STATUS, value);
  end while (int'(value[2:0]) != state && !front_end.done);
  tb_log::check(int'(value[2:0]) == state, $sformatf("channel never reached %s", name));
endtask

// One-edge resets in IDLE with a set applied, in SEARCH, in TRACK in burst 0 and in the data of
// burst 1, then bursts 2 and 3 received
task automatic event_reset_one_edge();
  logic [31:0] value;
  longint halfway = longint'(channel.data_time(
      channel.bursts[1], 0
  ) + settings.data_symbols * settings.sf);
  tb_log::check(channel.bursts.size() == 4, "the one-edge reset test needs four bursts");
  registers.write_shadow(settings.data_symbols);
  registers.request_update();
  reset_one_edge("in IDLE");
  start_traffic(settings.data_symbols);
  wait_state(STATE_SEARCH, "SEARCH");
  wait_cycles(1000);
  reset_one_edge("in SEARCH");
  registers.configure_and_enable(code, settings.data_symbols);
  wait_state(STATE_TRACK, "TRACK");
  reset_one_edge("in TRACK");
  registers.configure_and_enable(code, settings.data_symbols);
  wait_sample(halfway);
  registers.read_stat(REG_STATUS, value);
  tb_log::check(value[STATUS_IN_BURST], "burst 1 not in progress halfway through its data");
  reset_one_edge("in the data of burst 1");
  registers.configure_and_enable(code, settings.data_symbols);
  finish_bursts(2);
  expect_complete(2);
  expect_complete(3);
endtask

// Illegal SLIP, CODE_PERIOD and IN_SHIFT values requested while searching, then bursts received
task automatic event_illegal_sets();
  logic [31:0] acq_value = {
    4'h0, 4'(settings.in_shift), 4'h0, 12'(settings.window), 3'b000, 5'(settings.segments)
  };
  logic [31:0] slips[] = '{32'h0100_0000, -32'h0100_0000, 32'h7FFF_FFFF, 32'h8000_0000};
  start_traffic(settings.data_symbols);
  wait_state(STATE_SEARCH, "SEARCH");
  foreach (slips[i]) begin
    apb.write_ok(REG_SLIP, slips[i]);
    expect_rule(RULE_SLIP);
  end
  apb.write_ok(REG_SLIP, 32'h0);
  apb.write_ok(REG_CODE_PERIOD, 32'd1);
  expect_rule(RULE_PERIOD);
  apb.write_ok(REG_CODE_PERIOD, 32'(settings.period));
  for (int in_shift = 12; in_shift < 16; in_shift++) begin
    apb.write_ok(REG_ACQ, {acq_value[31:28], 4'(in_shift), acq_value[23:0]});
    expect_rule(RULE_IN_SHIFT);
  end
  apb.write_ok(REG_ACQ, acq_value);
  tb_log::note($sformatf("illegal sets refused by sample %0d", front_end.next_index));
  finish_bursts(0);
  for (int b = 0; b < channel.bursts.size(); b++) expect_complete(b);
endtask

// Stored code written again with no byte strobe and another value before the enable
task automatic event_code_strobes();
  tb_log::check(settings.stored, "the byte-strobe test needs a stored code");
  registers.load_code(code);
  for (int w = 0; w < 2 * 64; w++) apb.write_ok(REG_CODE + 12'(4 * w), ~code.word(w), 4'b0000);
  registers.configure_and_enable(code, settings.data_symbols, 0);
  front_end.paused = 0;
  tb_log::note("stored code written again without strobes, samples flowing");
  finish_bursts(0);
  for (int b = 0; b < channel.bursts.size(); b++) expect_complete(b);
endtask

task automatic run_event();
  void'($value$plusargs("event=%s", event_name));
  coverage = new();
  sample_directed_config();
  coverage.sample_event(tb_coverage::EVENT_RESET_INITIAL);
  start_polling();
  case (event_name)
    "levels": event_levels();
    "ppm": event_ppm();
    "abort": event_abort();
    "decoy": event_decoy();
    "overflow": event_overflow();
    "lost": event_lost();
    "reset_between": event_reset_between();
    "reload": event_reload();
    "one_symbol": event_one_symbol();
    "reacq_timeout": event_reacq_timeout();
    "enable_latency": event_enable_latency();
    "early_enable": event_early_enable();
    "reset_segments": event_reset_segments();
    "reset_one_edge": event_reset_one_edge();
    "illegal_sets": event_illegal_sets();
    "code_strobes": event_code_strobes();
    default: tb_log::fail($sformatf("unknown event %s", event_name));
  endcase
endtask
