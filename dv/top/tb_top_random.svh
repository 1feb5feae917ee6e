// Constrained-random traffic, included in tb_top

tb_random draw;
tb_coverage coverage;
bit polling = 0;
int trace = 0;
bit may_truncate[tb_random::MAX_BURSTS];
bit stalled_burst[tb_random::MAX_BURSTS];
bit cut_burst[tb_random::MAX_BURSTS];
int reports_sampled = 0;
int overflow_reports = 0;
int first_scored = 0;
int noise_seed = 0;
int corner_errors = 0;

// Draw the seed's configuration before the plant is built
function automatic void draw_random();
  void'($value$plusargs("trace=%d", trace));
  draw = new(settings);
  coverage = new();
  draw.draw();
  draw.show();
  program_lock();

  // Stop after the settings lines with +draw_only=1
  if ($test$plusargs("draw_only")) begin
    $display("random: draw only, no traffic");
    $finish;
  end
endfunction

localparam int LOCK_THRESH_RESET = 'h01F2;
localparam int LOCK_WRITE_SHARE = 'h0030;
localparam int REACQ_TIMEOUT_RESET = 64;

// Lock threshold for the drawn operating point, half the main path's lock statistic
function automatic void program_lock();
  real others = 0.0;
  real noise_share = settings.noise ? 1.0 / $pow(10.0, settings.snr_db / 10.0) : 0.0;
  real total;
  real on_path;
  real off_path;
  int  shortest = settings.dump_chips < settings.sf ? settings.dump_chips : settings.sf;
  int  half;
  int  half_share;
  int  shown;

  // Total power before the chip filter, in units of the main path's chip power
  for (int p = 1; p < settings.paths; p++)
  others += settings.gain_re[p] ** 2 + settings.gain_im[p] ** 2;
  total = 1.0 + others + 2.0 * noise_share;

  // Mean |P|^2/n of a dump over the AGC target power, on the main path and off every path
  on_path = (shortest + others + noise_share) / total;
  off_path = (1.0 + others + noise_share) / total;
  half = int'($floor(256.0 * on_path / 2.0 + 0.5));
  if (half < 1) half = 1;
  if (half > LOCK_THRESH_RESET) half = LOCK_THRESH_RESET;

  // Write LOCK exactly where the seed wrote it before the statistic was normalized, where half
  // the main path's share lay below 0x0030, so that every seed keeps its register traffic and
  // with it the timing of its stimulus.
  half_share = int'($floor(256.0 * (1.0 / total) / 2.0 + 0.5));
  if (settings.lock_thresh < 0 && half_share < LOCK_WRITE_SHARE) settings.lock_thresh = half;
  shown = settings.lock_thresh < 0 ? LOCK_THRESH_RESET : settings.lock_thresh;
  $display(
      "random: LOCK.THRESH 0x%04h (%.4f, %s), on-path %.4f, off-path %.4f at %0d-chip dumps, DWELL %0d",
      shown, shown / 256.0, settings.lock_thresh < 0 ? "reset" : "written", on_path, off_path,
      shortest, settings.lock_dwell);
endfunction

// Lay out the drawn bursts; a decoy carries the inverted unique word
function automatic void plan_random();
  int guard = draw.random_guard_chips();
  for (int b = 0; b < draw.bursts; b++) begin
    int gap = draw.gaps[b];
    logic [127:0] pattern = settings.uw_pattern;
    if (b > 0 && gap < guard) gap = guard;

    // Leave room after a reset for the new configuration, after an abort and after a decoy's timeout
    if (b > 0 && b - 1 == draw.reset_burst) gap += 8192;
    if (b > 0 && b - 1 == draw.reset_burst && draw.reset_in_data) gap += draw.cut_cost_chips();
    if (b > 0 && b - 1 == draw.abort_burst) gap += 2048 + draw.cut_cost_chips();
    if (b > 0 && b - 1 == draw.decoy_burst) gap += settings.uw_timeout * settings.sf;
    if (b == draw.decoy_burst) settings.uw_pattern = ~pattern;
    channel.add(transmitter.make(b, draw.data_of(b)), gap);
    settings.uw_pattern = pattern;
  end
  channel.total_samples += 4096 + 2 * settings.sf;

  // Draw the noise and the sink's pattern afresh for the same plan and data
  if ($value$plusargs("noise_seed=%d", noise_seed)) begin
    void'($urandom(noise_seed));
    $display("random: noise and sink drawn from seed %0d", noise_seed);
  end
endfunction

// Sample of the channel at which data symbol 0 of a burst starts on the main path
function automatic longint data_sample(int burst);
  return longint'(channel.data_time(channel.bursts[burst], 0));
endfunction

function automatic longint end_sample(int burst);
  tb_burst item = channel.bursts[burst];
  return longint'(item.start + item.total_chips * channel.chip_period + channel.delay[0]);
endfunction

task automatic wait_sample(longint index);
  while (front_end.next_index < index && !front_end.done) wait_cycles(4);
endtask

// Poll STATUS for the channel states and their transitions
task automatic poll_state();
  logic [31:0] value;
  int previous = -1;
  int polls = 0;
  while (polling) begin
    registers.read_stat(REG_STATUS, value);
    if (trace && previous != int'(value[2:0]))
      tb_log::note(
          $sformatf(
          "state %0d at sample %0d, STATUS 0x%04h", value[2:0], front_end.next_index, value[15:0]));

    // Follow the carrier word in bins off the channel at +trace=2
    if (trace > 1 && (previous != int'(value[2:0]) || polls % 64 == 0)) begin
      logic [31:0] word;
      registers.read_stat(REG_FREQ, word);
      tb_log::note($sformatf(
                   "FREQ %0d, %.3f bins off the channel, state %0d",
                   $signed(
                       word
                   ),
                   ($signed(
                       word
                   ) - channel.cycles_per_sample * 4294967296.0) / 2097152.0,
                   value[2:0]
                   ));
    end
    polls++;
    coverage.sample_state(previous, int'(value[2:0]));
    previous = int'(value[2:0]);
    wait_cycles(4);
  end
endtask

// Sample every report that the scoreboard has taken
function automatic void watch_pending_reports();
  while (scoreboard.report_log.size() > 0) begin
    int code = scoreboard.report_log.pop_front();
    coverage.sample_report(code >> 16, (code >> 8) & 'hFF, code & 'hF);
    if (trace)
      tb_log::note(
          $sformatf(
          "report status %0d code %0d fingers %b", code >> 16, (code >> 8) & 'hFF, code & 'hF));
    overflow_reports += (((code >> 8) & 'hFF) == TRUNC_OVERFLOW);
    reports_sampled++;
  end
endfunction

task automatic watch_reports();
  forever begin
    wait_cycles(8);
    watch_pending_reports();
  end
endtask

// Shadow, RW and update writes inside a burst; the new length applies from the next burst
task automatic update_in_burst();
  logic [31:0] value;
  bit slverr;
  int burst = draw.update_burst;
  wait_sample(data_sample(burst));
  registers.read_stat(REG_STATUS, value);
  if (!value[STATUS_IN_BURST])
    tb_log::note($sformatf("burst %0d is not in progress at its data symbol 0", burst));
  apb.write(REG_SF, 32'(settings.sf), slverr);
  tb_log::check(!slverr, "shadow write without a pending update got PSLVERR");
  apb.write_ok(REG_DATA_SYMBOLS, 32'(draw.data_later));
  registers.read_stat(REG_DATA_SYMBOLS, value);
  tb_log::check(value == draw.data_later, $sformatf("shadow DATA_SYMBOLS reads %0d", value));
  apb.write_ok(REG_IRQ_ENABLE, 32'h0000_007F);
  registers.read_stat(REG_IRQ_ENABLE, value);
  tb_log::check(value == 32'h7F, "RW write of IRQ_ENABLE did not act at once");
  apb.write_ok(REG_IRQ_ENABLE, 32'h0000_00FF);
  apb.write_ok(REG_UPDATE, 32'h1 << UPDATE_REQUEST);
  registers.read_stat(REG_STATUS, value);
  if (value[STATUS_IN_BURST]) begin
    coverage.sample_event(tb_coverage::EVENT_SHADOW_WRITE_IN_BURST);
    coverage.sample_event(tb_coverage::EVENT_RW_WRITE_IN_BURST);
    coverage.sample_event(tb_coverage::EVENT_UPDATE_REQUEST_IN_BURST);
    tb_log::check(value[STATUS_UPDATE_PENDING], $sformatf(
                  "update requested inside burst %0d is not pending", burst));

    // Expect a shadow write to bounce while the set is pending
    apb.write(REG_DATA_SYMBOLS, 32'd1, slverr);
    registers.read_stat(REG_STATUS, value);
    if (value[STATUS_UPDATE_PENDING]) begin
      tb_log::check(slverr, "shadow write while pending got no PSLVERR");
      registers.read_stat(REG_DATA_SYMBOLS, value);
      tb_log::check(value == draw.data_later, $sformatf(
                    "refused shadow write changed DATA_SYMBOLS to %0d", value));
      coverage.sample_event(tb_coverage::EVENT_REFUSED_WHILE_PENDING);
    end
  end else tb_log::note($sformatf("burst %0d ended before the update request", burst));
  tb_log::note($sformatf("update to %0d data symbols requested in burst %0d", draw.data_later, burst
               ));

  // Expect the set applied at the end of this burst, before the next unique word
  wait_sample(data_sample(burst + 1) - longint'(settings.uw_length * settings.sf * 2));
  registers.read_stat(REG_STATUS, value);
  if (channel.bursts[burst].matched > 0) begin
    tb_log::check(!value[STATUS_UPDATE_PENDING], $sformatf(
                  "update still pending at the unique word of burst %0d", burst + 1));
    if (!value[STATUS_UPDATE_PENDING])
      coverage.sample_event(tb_coverage::EVENT_UPDATE_APPLIED_AFTER);
  end else begin
    tb_log::note($sformatf("burst %0d was not delivered, so its end need not have come", burst));
  end
endtask

// Clear CTRL.ENABLE halfway through a burst's data, then enable again
task automatic abort_in_burst();
  logic [31:0] value;
  int burst = draw.abort_burst;
  wait_sample(data_sample(burst) + longint'(draw.data_of(burst) * settings.sf));
  registers.read_stat(REG_STATUS, value);
  apb.write_ok(REG_CTRL, 32'h0);
  wait_cycles(8);
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_ENABLE);
  if (value[STATUS_IN_BURST]) coverage.sample_event(tb_coverage::EVENT_ABORT_IN_BURST);
  tb_log::note($sformatf(
               "channel disabled and enabled again in burst %0d (in burst %0d)",
               burst,
               value[STATUS_IN_BURST]
               ));
endtask

// Hold the sink off from a burst's data symbol 0, and mark the bursts it can truncate
task automatic stall_sink();
  longint first;
  longint last;
  int burst = draw.stall_burst;
  wait_sample(data_sample(burst));
  first = front_end.next_index;

  // End the stall with the samples at the latest, so a long stall costs no idle simulation
  if (draw.stall_cycles > longint'((channel.total_samples - first) / settings.rate) + 2048)
    draw.stall_cycles = longint'((channel.total_samples - first) / settings.rate) + 2048;
  sink.stalled = 1;
  tb_log::note($sformatf("sink stalled for %0d cycles from sample %0d", draw.stall_cycles, first));
  wait_cycles(int'(draw.stall_cycles));
  sink.stalled = 0;
  if (draw.stall_cycles >= 20000) coverage.sample_event(tb_coverage::EVENT_LONG_STALL);

  // Mark the bursts that the stall and the FIFO drain after it can cut
  last = front_end.next_index + longint'(2.0 * FIFO_WORDS * 100.0 / settings.ready_percent
                                          * settings.rate) + 4096;
  for (int b = 0; b < draw.bursts; b++)
    if (end_sample(b) + 8192 >= first && channel.bursts[b].start <= last) begin
      may_truncate[b]  = 1;
      stalled_burst[b] = 1;
    end
  tb_log::note($sformatf("sink released at sample %0d", front_end.next_index));
endtask

// Every count restarts after a reset
function automatic void reset_bookkeeping();
  scoreboard.reset();
  scoreboard.reports = 0;
  scoreboard.complete = 0;
  scoreboard.truncated = 0;
  scoreboard.uw_misses = 0;
  scoreboard.chance_matches = 0;
  scoreboard.lost = 0;
  scoreboard.summaries = 0;
  scoreboard.symbols_delivered = 0;
  scoreboard.report_log.delete();
  overflow_reports = 0;
  sink.reset();
endfunction

// Reset in mid-traffic with an APB access and a sample in the first cycle after it
task automatic reset_in_traffic();
  logic [31:0] value;
  int burst = draw.reset_burst;
  bit in_data = draw.reset_in_data;
  bit was_in_burst;
  longint at = in_data ? data_sample(
      burst
  ) + longint'(draw.data_of(
      burst
  ) * settings.sf) : end_sample(
      burst
  ) + 4096;
  wait_sample(at);
  registers.read_stat(REG_STATUS, value);
  was_in_burst = value[STATUS_IN_BURST];
  tb_log::note($sformatf(
               "reset at sample %0d, %s burst %0d, IN_BURST %0d",
               front_end.next_index,
               in_data ? "inside" : "after",
               burst,
               was_in_burst
               ));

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
  // Complete the read within its one wait state
  for (int waited = 0; waited < 1 && apb_bus.pready !== 1'b1; waited++) @(posedge clk);
  tb_log::check(apb_bus.pready === 1'b1 && apb_bus.pslverr === 1'b0,
                "access in the first cycle after reset not completed");
  tb_log::check(apb_bus.prdata === ID_VALUE, $sformatf("ID read 0x%08h after reset", apb_bus.prdata
                ));
  coverage.sample_event(tb_coverage::EVENT_RESET_FIRST_CYCLE);
  coverage.sample_event(
      was_in_burst ? tb_coverage::EVENT_RESET_IN_BURST : tb_coverage::EVENT_RESET_BETWEEN_BURSTS);
  apb.idle();
  apb.bus.put();

  // Resume with the configuration of the next burst; a burst cut by the reset is not scored
  watch_pending_reports();
  reset_bookkeeping();
  if (in_data) begin
    may_truncate[burst] = 1;
    cut_burst[burst] = 1;
  end
  registers.read_stat(REG_CTRL, value);
  tb_log::check(value == 0, "CTRL not cleared by reset");
  registers.read_stat(REG_STAT_HANDOFFS, value);
  tb_log::check(value == 0, "HANDOFFS not cleared by reset");
  registers.configure_and_enable(code, draw.data_of(burst + 1));
  tb_log::check(front_end.dut_offset > 0, "sample count did not restart");
  first_scored = burst + 1;
endtask

function automatic bit random_accounted();
  int done = 0;
  for (int b = first_scored; b < channel.bursts.size(); b++)
  done += (channel.bursts[b].matched > 0 || b == draw.decoy_burst);
  return done + scoreboard.lost >= channel.bursts.size() - first_scored && !scoreboard.mid_burst();
endfunction

// Run the samples out and wait for the last reports
task automatic drain_random();
  longint sent;
  logic [31:0] value;
  longint longest = 2 * longint'(settings.sf) * longint'(
      settings.uw_timeout + (draw.data_first > draw.data_later ? draw.data_first : draw.data_later)
      + REACQ_TIMEOUT_RESET);
  longint added = 0;
  while (!front_end.done) wait_cycles(256);

  // Send noise until a burst still open has had time to close by its own timeouts
  // Keep sending through VERIFY and HANDOFF too, because IN_BURST rises only after the hand-off.
  registers.read_stat(REG_STATUS, value);
  while ((value[STATUS_IN_BURST] || value[2:0] == STATE_VERIFY || value[2:0] == STATE_HANDOFF)
         && added < longest) begin
    channel.total_samples += 8192;
    watchdog_limit += longint'(8192 / settings.rate) + 1;
    added += 8192;
    front_end.done = 0;
    while (!front_end.done) wait_cycles(256);
    registers.read_stat(REG_STATUS, value);
  end
  if (added > 0)
    tb_log::note($sformatf("random: %0d samples of noise added for a burst open", added));
  tb_log::note($sformatf("all %0d samples sent, draining", front_end.next_index));
  sent = cycle;
  while (!random_accounted() && cycle - sent < settings.drain_cycles) wait_cycles(64);
  wait_cycles(200);
endtask

// Paths merging and splitting, and skipped or repeated samples, seen by a delivered burst
function automatic void sample_channel_events(int burst);
  tb_burst item = channel.bursts[burst];
  real first = channel.data_time(item, 0) - settings.uw_length * settings.sf * channel.chip_period;
  real last = channel.data_time(item, 0) + item.data_symbols * settings.sf * channel.chip_period;
  real slips = (last - first) * (settings.ppm < 0.0 ? -settings.ppm : settings.ppm) * 1.0e-6;
  if (slips >= 1.0)
    coverage.sample_event(
        settings.ppm > 0.0 ? tb_coverage::EVENT_SKIP_MID_DWELL
                                             : tb_coverage::EVENT_REPEAT_MID_DWELL);
  if (draw.merge_path > 0) begin
    int p = draw.merge_path;
    real separation_first = (channel.delay_at(
        p, longint'(first)
    ) - channel.delay_at(
        0, longint'(first)
    )) / channel.chip_period;
    real separation_last = (channel.delay_at(
        p, longint'(last)
    ) - channel.delay_at(
        0, longint'(last)
    )) / channel.chip_period;
    bit crossed = (separation_first > 0.0) != (separation_last > 0.0);
    if (crossed || tb_channel::magnitude(
            separation_first
        ) < 1.0 || tb_channel::magnitude(
            separation_last
        ) < 1.0)
      coverage.sample_event(tb_coverage::EVENT_PATHS_MERGE);
    if (tb_channel::magnitude(
            separation_last
        ) > 1.0 && (crossed || tb_channel::magnitude(
            separation_first
        ) < 1.0))
      coverage.sample_event(tb_coverage::EVENT_PATHS_SPLIT);
  end
endfunction

// Every burst is delivered whole unless an event may cut it; misses within the model's Pd
task automatic random_checks(bit open);
  logic [31:0] value;
  int missed = 0;
  int unseen_in_stall = 0;
  int unseen_cut = 0;
  int remainder = 0;
  int decoy = (draw.decoy_burst >= first_scored) ? 1 : 0;
  int uw_allowed;
  int chance_allowed;
  int corner_handoffs = 0;
  int corner_missed = 0;
  real chance_risk;

  // Allow a unique-word miss for every hand-off the rest of a cut burst can take after the reset
  if (draw.reset_burst >= 0 && draw.reset_in_data) remainder += draw.cut_handoffs(draw.reset_burst);
  if (draw.abort_burst >= first_scored) remainder += draw.cut_handoffs(draw.abort_burst);
  uw_allowed = decoy + remainder + draw.allowed_misses + draw.allowed_false_alarms;

  // Allow every hand-off on a burst of the short-preamble corner outside its promise
  if (draw.short_corner_unpromised())
    for (int b = first_scored; b < draw.bursts; b++)
    if (b != draw.decoy_burst) corner_handoffs += draw.uncaught_handoffs(b);
  uw_allowed += corner_handoffs;

  // A hand-off that misses the true word ends in a miss or in a chance match, which the noise
  // match risk over one timeout and the preamble risk of the unique word bound
  chance_risk = draw.noise_match_risk() + draw.uw_risk;
  if (chance_risk > 1.0) chance_risk = 1.0;
  chance_allowed = tb_random::binomial_allowance(uw_allowed, chance_risk, tb_random::MISS_TAIL);
  for (int b = 0; b < draw.bursts; b++) begin
    tb_burst item = channel.bursts[b];
    if (b == draw.decoy_burst) begin
      tb_log::check(item.matched == 0, $sformatf(
                    "decoy burst %0d with an inverted unique word was delivered", b));
      coverage.sample_event(tb_coverage::EVENT_DECOY_BURST);
      continue;
    end
    // Excuse a burst cut by the reset or abort under that rule alone, even inside the stall
    if (item.matched == 0) begin
      unseen_cut += cut_burst[b];
      unseen_in_stall += stalled_burst[b] && !cut_burst[b];
      if (!may_truncate[b]) begin
        missed++;
        tb_log::note($sformatf("burst %0d missed", b));
      end
      continue;
    end
    if (!item.complete && !may_truncate[b])
      tb_log::check(0, $sformatf("burst %0d truncated with no event to cut it", b));
    if (item.complete) sample_channel_events(b);
  end
  // Count a burst near the stall without a report as lost, or else as missed
  if (unseen_in_stall > scoreboard.lost) begin
    tb_log::note($sformatf(
                 "%0d bursts around the stall not delivered, %0d lost bursts summarized",
                 unseen_in_stall,
                 scoreboard.lost
                 ));
    missed += unseen_in_stall - scoreboard.lost;
  end

  // Excuse every missed burst of the short-preamble corner outside its promise
  if (draw.short_corner_unpromised()) begin
    corner_missed = missed;
    missed = 0;
  end
  tb_log::check(missed <= draw.allowed_misses, $sformatf(
                "%0d bursts missed, the model's Pd explains %0d", missed, draw.allowed_misses));
  tb_log::check(scoreboard.uw_misses + scoreboard.chance_matches <= uw_allowed, $sformatf(
                "%0d unique-word misses and %0d chance matches, %0d allowed",
                scoreboard.uw_misses,
                scoreboard.chance_matches,
                uw_allowed
                ));
  tb_log::check(scoreboard.chance_matches <= chance_allowed, $sformatf(
                "%0d chance matches of the unique word, the unique-word risk %.1e explains %0d",
                scoreboard.chance_matches,
                chance_risk,
                chance_allowed
                ));

  // Print every excuse the test took
  tb_log::note($sformatf(
               "random: excused %0d bursts cut by a reset or abort, %0d around the stall with %0d lost summarized",
               unseen_cut,
               unseen_in_stall,
               scoreboard.lost
               ));
  tb_log::note($sformatf(
               "random: %0d unique-word misses, allowed %0d for the decoy, %0d for the rest of a cut burst, %0d missed bursts and %0d false hand-offs",
               scoreboard.uw_misses,
               decoy,
               remainder,
               draw.allowed_misses,
               draw.allowed_false_alarms
               ));

  if (draw.short_corner_unpromised())
    tb_log::note($sformatf(
                 "random: short-preamble corner outside its promise (SF %0d, rate %.3f, %.2f dB): excused %0d missed bursts, %0d bit errors, %0d frequency words, %0d hand-offs without the unique word allowed",
                 settings.sf,
                 settings.rate,
                 draw.effective_db,
                 corner_missed,
                 corner_errors,
                 scoreboard.freq_unchecked,
                 corner_handoffs
                 ));

  // Check that dropped words go with a report of truncation code 1
  registers.read_stat(REG_STAT_DROPPED_WORDS, value);
  if (!open)
    tb_log::check(
        (value > 0) == (overflow_reports > 0), $sformatf(
        "%0d dropped words and %0d reports with truncation code 1", value, overflow_reports));
  if (value > 0) coverage.sample_event(tb_coverage::EVENT_FIFO_FULL);
  if (scoreboard.lost > 0) coverage.sample_event(tb_coverage::EVENT_LOST_BURST);
  tb_log::note($sformatf(
               "random: %0d chance matches of the unique word (%0d allowed at a risk of %.1e per hand-off), scored as missed bursts",
               scoreboard.chance_matches,
               chance_allowed,
               chance_risk
               ));
  tb_log::note($sformatf(
               "random: %0d missed (%0d allowed), %0d bit errors (%0d allowed), %0d dropped words, %0d reports sampled",
               missed,
               draw.allowed_misses,
               scoreboard.bit_errors,
               draw.allowed_errors,
               value,
               reports_sampled
               ));
endtask

// Whole random test
task automatic run_random();
  bit open;
  coverage.sample_config(settings, draw);
  coverage.sample_event(tb_coverage::EVENT_RESET_INITIAL);
  if (draw.stall_burst >= 0) settings.drain_cycles += int'(draw.stall_cycles);
  if (draw.abort_burst >= 0) begin
    may_truncate[draw.abort_burst] = 1;
    cut_burst[draw.abort_burst] = 1;
  end
  polling = 1;
  fork
    poll_state();
    watch_reports();
  join_none
  start_traffic(draw.data_of(0));
  fork
    if (draw.update_burst >= 0) update_in_burst();
    if (draw.abort_burst >= 0) abort_in_burst();
    if (draw.stall_burst >= 0) stall_sink();
  join_none
  if (draw.reset_burst >= 0) reset_in_traffic();
  drain_random();
  polling = 0;
  wait_cycles(16);
  watch_pending_reports();
  read_open(open);
  tb_log::check(!open, "a burst is still open after its timeouts");

  // Excuse the bit errors of the short-preamble corner outside its promise
  if (draw.short_corner_unpromised() && scoreboard.bit_errors > settings.max_errors) begin
    corner_errors = int'(scoreboard.bit_errors) - settings.max_errors;
    settings.max_errors = int'(scoreboard.bit_errors);
  end
  scoreboard.final_checks(first_scored, channel.bursts.size() - 1, open);
  check_statistics(open);
  random_checks(open);
endtask

// Print finger commands, lock changes, main-finger moves, symbol phase commands and channel states
// with the AGC level at +trace=3, and path runs with their peak lists and the delay of each
// candidate against each finger
initial void'($value$plusargs("trace=%d", trace));

logic                    [snf_pkg::NUM_FINGERS-1:0] traced_lock = '0;
logic                    [   snf_pkg::FINGER_W-1:0] traced_main = '0;
snf_pkg::channel_state_e                            traced_state = snf_pkg::CH_IDLE;
logic                                               traced_check = 1'b0;
logic                                               traced_erase = 1'b0;
logic                    [                     7:0] traced_count = '0;
always @(posedge clk) begin
  if (trace > 2 && rst_n) begin
    if (dut.acq_cmd_valid && dut.acq_cmd_ready && dut.acq_cmd.mode == snf_pkg::ACQ_RUN_PATH)
      $display(
          "[%0t] path run%0s of %0d dwells taken at sample %0d, start index %0d",
          $time,
          dut.acq_cmd.whole ? " (preamble)" : "",
          dut.acq_cmd.dwells,
          front_end.next_index,
          dut.acq_cmd.start_index
      );
    if (dut.acq_result.done && dut.acq_result.mode == snf_pkg::ACQ_RUN_PATH)
      $display(
          "[%0t] path result at sample %0d, best peak %0d at offset %0d, noise sum %0d",
          $time,
          front_end.next_index,
          dut.acq_result.peak[0].energy,
          dut.acq_result.peak[0].location.offset,
          dut.acq_result.noise_sum
      );
    if (dut.acq_result.done && dut.acq_result.mode == snf_pkg::ACQ_RUN_PATH)
      for (int p = 0; p < snf_pkg::NUM_PEAKS; p++)
      if (dut.acq_result.peak[p].valid)
        $display(
            "[%0t] path result entry %0d: energy %0d at offset %0d bin %0d",
            $time,
            p,
            dut.acq_result.peak[p].energy,
            dut.acq_result.peak[p].location.offset,
            dut.acq_result.peak[p].location.bin
        );
    if (dut.u_dwell.u_path.compare_done && dut.u_dwell.u_path.step_r.name() == "STEP_COMPARE_WAIT")
      $display(
          "[%0t] path candidate %0d against finger %0d: delay %0d/128 chip, side %0d near %0d within %0d",
          $time,
          dut.u_dwell.u_path.chosen_r,
          dut.u_dwell.u_path.compare_finger_r,
          dut.u_dwell.u_path.compare_delay,
          dut.u_dwell.u_path.compare_side,
          dut.u_dwell.u_path.compare_near,
          dut.u_dwell.u_path.compare_within
      );
    if (dut.u_dwell.u_path.step_r.name() == "STEP_DECIDE" && dut.u_dwell.u_path.i_enable)
      $display(
          "[%0t] path candidate %0d decided: within %0d near %0d free %0d",
          $time,
          dut.u_dwell.u_path.chosen_r,
          dut.u_dwell.u_path.within_r,
          dut.u_dwell.u_path.near_r,
          dut.u_dwell.u_path.free_found
      );
    if (dut.finger_cmd.assign_valid || dut.finger_cmd.release_valid)
      $display(
          "[%0t] finger %0d %s at sample %0d, start index %0d",
          $time,
          dut.finger_cmd.finger,
          dut.finger_cmd.assign_valid ? "assigned" : "released",
          front_end.next_index,
          dut.finger_cmd.start_index
      );
    for (int f = 0; f < snf_pkg::NUM_FINGERS; f++)
    if (dut.finger_status[f].locked != traced_lock[f]) begin
      $display("[%0t] finger %0d %s at sample %0d, code phase %0d, fine %0d (finger 0 at %0d, %0d)",
               $time, f, dut.finger_status[f].locked ? "locked" : "unlocked", front_end.next_index,
               dut.finger_status[f].code_phase, dut.finger_status[f].fine,
               dut.finger_status[0].code_phase, dut.finger_status[0].fine);
      traced_lock[f] = dut.finger_status[f].locked;
    end
    if (dut.main_finger != traced_main) begin
      $display("[%0t] main finger %0d at sample %0d", $time, dut.main_finger, front_end.next_index);
      traced_main = dut.main_finger;
    end
    if (dut.u_symbol.command_valid || dut.u_symbol.step_valid || dut.u_symbol.bank_valid)
      $display(
          "[%0t] symbol phase %0s, delta %0d at sample %0d, finger 0 code phase %0d fine %0d",
          $time,
          dut.u_symbol.command_valid ? "alignment" : dut.u_symbol.bank_valid ? "bank" : "loop",
          dut.u_symbol.command_valid ? int'(dut.u_symbol.command_delta) :
          dut.u_symbol.bank_valid ? int'(dut.u_symbol.bank_delta) :
          dut.u_symbol.step_later ? 1 : -1,
          front_end.next_index,
          dut.finger_status[0].code_phase,
          dut.finger_status[0].fine
      );
    if (dut.u_dwell.state_r != traced_state) begin
      $display("[%0t] channel %s at sample %0d, AGC gain %0.4f, power %0.3f of the target", $time,
               dut.u_dwell.state_r.name(), front_end.next_index, real'(dut.agc_gain) / 4096.0,
               real'(dut.agc_power) / (65536.0 * real'(dut.cfg.agc_target)));
      traced_state = dut.u_dwell.state_r;
    end
    if (dut.u_dwell.u_path.check_r != traced_check || dut.u_dwell.o_erase != traced_erase) begin
      $display("[%0t] fade check %0d, erase %0d at sample %0d", $time, dut.u_dwell.u_path.check_r,
               dut.u_dwell.o_erase, front_end.next_index);
      traced_check = dut.u_dwell.u_path.check_r;
      traced_erase = dut.u_dwell.o_erase;
    end
    if (trace > 3 && dut.finger_status[dut.main_finger].lock_count != traced_count) begin
      $display("[%0t] main finger lock count %0d at sample %0d", $time,
               dut.finger_status[dut.main_finger].lock_count, front_end.next_index);
      traced_count = dut.finger_status[dut.main_finger].lock_count;
    end
  end
end

// Print every lock test of the main finger at +trace=5, as the mean dump statistic over the AGC
// target power
for (genvar f = 0; f < snf_pkg::NUM_FINGERS; f++) begin : g_lock_trace
  always @(posedge clk) begin
    if (trace > 4 && rst_n && dut.main_finger == f &&
        dut.g_finger[f].u_finger.u_lock.check_valid_r)
      $display("[%0t] finger %0d lock test at sample %0d: statistic %0.3f of threshold %0.3f, count %0d",
               $time, f, front_end.next_index,
               real'(dut.g_finger[f].u_finger.u_lock.check_sum_r) /
                   real'(dut.g_finger[f].u_finger.u_lock.thresh_r) *
                   real'(dut.cfg.lock_thresh) / 256.0,
               real'(dut.cfg.lock_thresh) / 256.0,
               dut.finger_status[f].lock_count);
  end
end

// Print carrier commands, FLL starts and stops and every move of the carrier word in bins off
// the channel at +carrier_trace=1. Unlike the FREQ reads of +trace=2 it makes no APB access, so
// the run stays the same as without it.
int carrier_trace = 0;
initial void'($value$plusargs("carrier_trace=%d", carrier_trace));

function automatic real bins_off(logic [31:0] word);
  return ($signed(word) - channel.cycles_per_sample * 4294967296.0) / 2097152.0;
endfunction

logic [31:0] traced_freq = '0;
logic        traced_fll = 1'b0;
always @(posedge clk) begin
  if (carrier_trace > 0 && rst_n && channel != null) begin
    // Name every command, with the word of a set
    if (dut.carrier_cmd.set_valid && dut.carrier_cmd.fll_start)
      $display("[%0t] carrier set with FLL start at sample %0d, word %.3f bins off the channel",
               $time, front_end.next_index, bins_off(dut.carrier_cmd.set_freq));
    else if (dut.carrier_cmd.set_valid)
      $display("[%0t] carrier set at sample %0d, word %.3f bins off the channel", $time,
               front_end.next_index, bins_off(dut.carrier_cmd.set_freq));
    else if (dut.carrier_cmd.fll_start)
      $display("[%0t] carrier FLL start at sample %0d", $time, front_end.next_index);
    if (dut.carrier_cmd.restore)
      $display("[%0t] carrier restore at sample %0d", $time, front_end.next_index);
    if (dut.carrier_cmd.afc_start)
      $display("[%0t] carrier AFC start at sample %0d", $time, front_end.next_index);
    if (dut.carrier_cmd.discard)
      $display("[%0t] carrier discard at sample %0d", $time, front_end.next_index);

    // Follow the FLL and every move of the word
    if (dut.fll_running != traced_fll) begin
      $display("[%0t] FLL %s at sample %0d", $time, dut.fll_running ? "running" : "stopped",
               front_end.next_index);
      traced_fll = dut.fll_running;
    end
    if (dut.carrier_freq != traced_freq) begin
      $display("[%0t] carrier word %0d, %.3f bins off the channel at sample %0d, state %s", $time,
               $signed(dut.carrier_freq), bins_off(dut.carrier_freq), front_end.next_index,
               dut.u_dwell.state_r.name());
      traced_freq = dut.carrier_freq;
    end
  end
end
