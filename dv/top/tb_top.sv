// Sunfish-DSSS top-level testbench

module tb_top;
  import tb_top_pkg::*;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   irq;
  longint cycle = 0;
  longint watchdog_limit = 0;

  always #1 clk = ~clk;

  tb_sample_if samples (
      .clk  (clk),
      .rst_n(rst_n)
  );
  tb_apb_if apb_bus (.clk(clk));
  tb_axis_if stream (
      .clk  (clk),
      .rst_n(rst_n)
  );

  snf_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sample_valid(samples.valid),
      .i_sample_i    (samples.sample_i),
      .i_sample_q    (samples.sample_q),
      .i_psel        (apb_bus.psel),
      .i_penable     (apb_bus.penable),
      .i_pwrite      (apb_bus.pwrite),
      .i_paddr       (apb_bus.paddr),
      .i_pwdata      (apb_bus.pwdata),
      .i_pstrb       (apb_bus.pstrb),
      .i_pprot       (apb_bus.pprot),
      .o_prdata      (apb_bus.prdata),
      .o_pready      (apb_bus.pready),
      .o_pslverr     (apb_bus.pslverr),
      .o_tdata       (stream.tdata),
      .o_tkeep       (stream.tkeep),
      .o_tlast       (stream.tlast),
      .o_tuser       (stream.tuser),
      .o_tvalid      (stream.tvalid),
      .i_tready      (stream.tready),
      .o_irq         (irq)
  );

  tb_settings settings;
  tb_code code;
  tb_transmitter transmitter;
  tb_channel channel;
  tb_front_end front_end;
  tb_apb_host apb;
  tb_axis_sink sink;
  tb_scoreboard scoreboard;
  tb_registers registers;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (watchdog_limit > 0 && cycle > watchdog_limit) begin
      $display("[%0t] watchdog: no verdict after %0d cycles", $time, cycle);
      tb_log::fail($sformatf("watchdog after %0d cycles", cycle));
      tb_log::verdict();
      $finish;
    end
  end

  // End events and the return to SEARCH for the guard check, entries to REACQ for the erasure
  // bound, and burst starts for the frequency check
  always @(posedge clk) begin
    if (scoreboard != null && rst_n) begin
      scoreboard.watch_guard(dut.burst_event.complete, int'(dut.burst_seq),
                             dut.channel_state == snf_pkg::CH_SEARCH);
      scoreboard.watch_reacq(dut.channel_state == snf_pkg::CH_REACQ, int'(dut.burst_seq));
      scoreboard.watch_start(dut.burst_event.start, int'(dut.burst_seq));
    end
  end

  // Lag of every finger behind the main finger, taken from their latest chips in the same
  // frame. Chips up to 32 cycles after a symbol phase command may carry either frame, so they
  // are left out.
  localparam int FRAME_SETTLE = 32;
  real finger_time[FINGERS];
  longint finger_position[FINGERS];
  int finger_frame[FINGERS];
  bit finger_settled[FINGERS];
  real finger_behind[FINGERS];
  bit finger_measured[FINGERS];
  int frame_count = 0;
  longint command_cycle = -FRAME_SETTLE;
  int main_before = 0;
  bit lag_open = 1'b0;
  real lag_kept = 0.0;
  int lag_seq = 0;
  bit lag_done = 1'b0;

  always @(negedge clk) begin
    if (scoreboard != null && rst_n) begin
      int main;
      real lag;
      longint ahead;

      // Count the frames
      if (dut.sym_phase_cmd.valid) begin
        frame_count++;
        command_cycle = cycle;
      end

      // Note the latest chip of every finger
      main = int'(dut.main_finger);
      for (int f = 0; f < FINGERS; f++) begin
        if (!dut.finger_status[f].active || main != main_before) finger_measured[f] = 1'b0;
        if (!dut.finger_status[f].active) finger_settled[f] = 1'b0;
        else if (dut.finger_status[f].chip_valid) begin
          finger_time[f] = real'(dut.finger_status[f].chip_index) -
              real'(dut.finger_status[f].fine) / 32.0;
          finger_position[f] = longint'(dut.finger_status[f].sym_index) * settings.sf +
              longint'(dut.finger_status[f].chip_in_sym);
          finger_frame[f] = frame_count;
          finger_settled[f] = cycle >= command_cycle + FRAME_SETTLE;
        end
      end
      main_before = main;

      // Measure how far each finger trails the main finger on the same chip
      for (int f = 0; f < FINGERS; f++)
      if (f != main && finger_settled[f] && finger_settled[main] &&
          finger_frame[f] == finger_frame[main]) begin
        ahead = finger_position[main] - finger_position[f];
        if (ahead > (longint'(1) << (snf_pkg::SYM_INDEX_W - 1)) * settings.sf)
          ahead -= (longint'(1) << snf_pkg::SYM_INDEX_W) * settings.sf;
        if (ahead < -(longint'(1) << (snf_pkg::SYM_INDEX_W - 1)) * settings.sf)
          ahead += (longint'(1) << snf_pkg::SYM_INDEX_W) * settings.sf;
        finger_behind[f] = finger_time[f] - finger_time[main] + real'(ahead) * channel.chip_period;
        finger_measured[f] = 1'b1;
      end

      // Take the latest finger in lock from the main finger's last data chip to the end event
      // The end waits for every finger that is in lock while it passes its last data chip, so a
      // finger that locks again after the main finger has passed the end still extends the guard.
      if (!lag_open && !lag_done && ((dut.soft_symbol.valid && dut.soft_symbol.last) ||
                        dut.u_burst.past_end_r[main])) begin
        lag_open = 1'b1;
        lag_kept = 0.0;
        lag_seq  = int'(dut.burst_seq);
      end
      if (lag_open) begin
        lag = lag_kept;
        for (int f = 0; f < FINGERS; f++)
        if (f != main && finger_measured[f] && dut.finger_status[f].locked &&
            finger_behind[f] > lag)
          lag = finger_behind[f];
        lag_kept = lag;
        scoreboard.watch_lag(lag_seq, lag);
      end
      if (lag_open && (dut.burst_event.complete || dut.channel_state == snf_pkg::CH_SEARCH)) begin
        lag_open = 1'b0;
        lag_done = 1'b1;
      end
      if (lag_done && !dut.u_burst.past_end_r[main]) lag_done = 1'b0;
    end
  end

  // Build the plant and the bus agents
  function automatic void build();
    code = new();
    if (settings.stored) code.make_stored(settings.period);
    else
      code.make_gold(settings.degree, settings.poly_a, settings.fill_a, settings.poly_b,
                     settings.fill_b, settings.period);
    transmitter = new(settings, code);
    channel = new(settings, transmitter);
    front_end = new(samples, settings, channel);
    apb = new(apb_bus);
    sink = new(stream, settings.ready_percent);
    scoreboard = new(settings, channel, front_end, sink, code);
    registers = new(apb, settings);
  endfunction

  // Lay out the bursts; later bursts may use another data length
  function automatic void plan(int count, int later_data);
    int guard = settings.guard_chips();
    for (int b = 0; b < count; b++) begin
      int gap = (b == 0) ? settings.first_gap_chips : settings.gap_chips;
      if (settings.gap_sweep_chips > 0 && b > 0) gap += (b * settings.gap_sweep_chips / count);

      // The preamble is counted from the end of the guard, so a shorter gap would eat into it
      if (b > 0 && gap < guard) begin
        tb_log::note($sformatf(
                     "gap before burst %0d raised from %0d to the guard of %0d chips", b, gap, guard
                     ));
        gap = guard;
      end
      channel.add(transmitter.make(b, b == 0 ? settings.data_symbols : later_data), gap);
    end
    channel.total_samples += settings.tail_samples + 2 * settings.sf;
  endfunction

  task automatic reset_dut(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    if (settings.index_preset != 0) preset_index(settings.index_preset);
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    if (settings.index_preset != 0) begin
      // Release after the last reset edge, so that the count starts from the preset
      @(negedge clk);
      release dut.u_frontend.index_low_r;
      release dut.u_frontend.index_high_r;
      release dut.u_frontend.index_low_last_r;
    end
  endtask

  // Hold the DUT's sample count at a preset through the reset
  task automatic preset_index(longint preset);
    localparam int HALF = snf_pkg::INDEX_W / 2;
    logic [snf_pkg::INDEX_W-1:0] value = snf_pkg::INDEX_W'(preset);
    force dut.u_frontend.index_low_r = value[HALF-1:0];
    force dut.u_frontend.index_high_r = value[snf_pkg::INDEX_W-1:HALF];
    force dut.u_frontend.index_low_last_r = value[HALF-1:0] == '1;
    front_end.index_preset = preset;
    tb_log::note($sformatf("DUT sample count preset to %0d at reset", preset));
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit all_accounted(int first_burst);
    int matched = 0;
    for (int b = first_burst; b < channel.bursts.size(); b++)
    matched += (channel.bursts[b].matched > 0);
    return matched + scoreboard.lost >= channel.bursts.size() - first_burst && !scoreboard.mid_burst();
  endfunction

  // Run the samples out and wait for the last reports
  task automatic drain(int first_burst);
    longint sent;
    longint shown = 0;
    while (!front_end.done) begin
      wait_cycles(256);
      if (front_end.next_index - shown >= 100000) begin
        shown = front_end.next_index;
        tb_log::note($sformatf(
                     "sample %0d of %0d, %0d reports",
                     front_end.next_index,
                     channel.total_samples,
                     scoreboard.reports
                     ));
      end
    end
    tb_log::note($sformatf("all %0d samples sent, draining", front_end.next_index));
    sent = cycle;
    while (!all_accounted(first_burst) && cycle - sent < settings.drain_cycles) wait_cycles(64);
    wait_cycles(200);
  endtask

  // A hand-off on the final noise cannot end once the samples stop
  task automatic read_open(output bit open);
    logic [31:0] value;
    registers.read_stat(REG_STATUS, value);
    open = value[STATUS_IN_BURST];
    if (open) tb_log::note("a burst is still open after the last sample");
  endtask

  // Compare the statistics counters with the stream
  task automatic check_statistics(bit open);
    logic [31:0] value;
    longint shown;
    registers.read_stat(REG_STAT_BURSTS_DONE, value);
    tb_log::check(value == scoreboard.complete, $sformatf(
                  "BURSTS_DONE %0d, stream has %0d complete", value, scoreboard.complete));
    registers.read_stat(REG_STAT_BURSTS_TRUNC, value);
    tb_log::check(value == scoreboard.truncated, $sformatf(
                  "BURSTS_TRUNC %0d, stream has %0d truncated", value, scoreboard.truncated));
    registers.read_stat(REG_STAT_UW_MISSES, value);
    tb_log::check(value == scoreboard.uw_misses, $sformatf(
                  "UW_MISSES %0d, stream has %0d", value, scoreboard.uw_misses));
    registers.read_stat(REG_STAT_LOST_BURSTS, value);
    tb_log::check(value == scoreboard.lost, $sformatf(
                  "LOST_BURSTS %0d, stream has %0d", value, scoreboard.lost));

    // The open burst may hold symbols in a data word that is not closed yet
    shown = scoreboard.symbols_delivered + scoreboard.open_symbols();
    registers.read_stat(REG_STAT_SYMBOLS, value);
    if (open)
      tb_log::check(value >= shown && value < shown + KEEP_BITS / settings.bits_per_symbol(),
                    $sformatf("SYMBOLS %0d, stream has %0d with a burst open", value, shown));
    else
      tb_log::check(value == scoreboard.symbols_delivered, $sformatf(
                    "SYMBOLS %0d, stream has %0d", value, scoreboard.symbols_delivered));

    // Erasures and lost locks, when a test bounds them
    if (settings.max_erasures >= 0)
      tb_log::check(
          scoreboard.erasures <= settings.max_erasures, $sformatf(
          "%0d erased symbols, at most %0d allowed", scoreboard.erasures, settings.max_erasures));
    if (settings.max_lock_losses >= 0) begin
      registers.read_stat(REG_STAT_LOCK_LOSSES, value);
      tb_log::note($sformatf("LOCK_LOSSES %0d", value));
      tb_log::check(value <= settings.max_lock_losses, $sformatf(
                    "LOCK_LOSSES %0d, at most %0d allowed", value, settings.max_lock_losses));
    end
    registers.read_stat(REG_STAT_HANDOFFS, value);
    tb_log::check(value == scoreboard.next_sequence + open, $sformatf(
                  "HANDOFFS %0d, stream accounts for %0d sequence numbers and %0d open burst",
                  value,
                  scoreboard.next_sequence,
                  open
                  ));
    if (scoreboard.next_sequence + open > 0) begin
      registers.read_stat(REG_BURST_SEQ, value);
      tb_log::check(value == scoreboard.next_sequence + open - 1, $sformatf(
                    "BURST_SEQ %0d, last sequence %0d", value, scoreboard.next_sequence + open - 1
                    ));
    end
    if (scoreboard.complete > 0) begin
      registers.read_stat(REG_IRQ_STATUS, value);
      tb_log::check(value[IRQ_BURST_DONE] && irq === 1'b1, "BURST_DONE interrupt not raised");
      apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_BURST_DONE);
      registers.read_stat(REG_IRQ_STATUS, value);
      tb_log::check(!value[IRQ_BURST_DONE], "BURST_DONE not cleared by writing 1");
    end
  endtask

  task automatic start_traffic(int data_symbols);
    registers.configure_and_enable(code, data_symbols);
    front_end.paused = 0;
    tb_log::note("channel enabled, samples flowing");
  endtask

  // Bursts scored against the truth
  task automatic run_bursts();
    bit open;
    start_traffic(settings.data_symbols);
    drain(0);
    read_open(open);
    scoreboard.final_checks(0, channel.bursts.size() - 1, open);
    check_statistics(open);
  endtask

  // Sink held off over several bursts, then released
  task automatic run_stall();
    int hold_bursts = 3;
    bit open;
    void'($value$plusargs("hold=%d", hold_bursts));
    settings.allow_truncation = 1;
    sink.stalled = 1;
    start_traffic(settings.data_symbols);
    while (front_end.next_index < channel.bursts[hold_bursts-1].start
                                  + channel.bursts[hold_bursts-1].total_chips * channel.chip_period + 2048)
      wait_cycles(256);
    tb_log::note($sformatf("sink released after %0d bursts", hold_bursts));
    sink.stalled = 0;
    drain(0);
    read_open(open);
    scoreboard.final_checks(0, channel.bursts.size() - 1, open);
    tb_log::check(scoreboard.truncated + scoreboard.lost > 0,
                  "stalled sink caused neither a truncation nor a lost burst");
    check_statistics(open);
  endtask

  // Register write and update request inside a burst
  task automatic run_update();
    logic [31:0] value;
    bit slverr;
    bit open;
    int later = settings.later_data;
    int polls = 0;
    start_traffic(settings.data_symbols);
    do begin
      wait_cycles(32);
      registers.read_stat(REG_STATUS, value);
      polls++;
    end while (!value[STATUS_IN_BURST] && !front_end.done);
    tb_log::check(value[STATUS_IN_BURST], "STATUS.IN_BURST never rose");
    tb_log::note($sformatf("in burst after %0d polls, writing DATA_SYMBOLS %0d", polls, later));

    // New shadow value and request
    apb.write_ok(REG_DATA_SYMBOLS, 32'(later));
    registers.read_stat(REG_DATA_SYMBOLS, value);
    tb_log::check(value == later, $sformatf("shadow DATA_SYMBOLS reads %0d", value));
    apb.write_ok(REG_IRQ_ENABLE, 32'h0000_007F);
    registers.read_stat(REG_IRQ_ENABLE, value);
    tb_log::check(value == 32'h7F, "RW register write during a burst did not act at once");
    apb.write_ok(REG_UPDATE, 32'h1 << UPDATE_REQUEST);
    registers.read_stat(REG_STATUS, value);
    tb_log::check(value[STATUS_UPDATE_PENDING] && value[STATUS_IN_BURST],
                  "update not pending inside the burst");

    // Shadow writes bounce while pending
    apb.write(REG_SF, 32'd32, slverr);
    tb_log::check(slverr, "shadow write while pending got no PSLVERR");
    registers.read_stat(REG_SF, value);
    tb_log::check(value == settings.sf, $sformatf("refused shadow write changed SF to %0d", value));

    // The set applies at the end of this burst
    while (scoreboard.reports == 0 && !front_end.done) wait_cycles(64);
    wait_cycles(16);
    registers.read_stat(REG_STATUS, value);
    tb_log::check(!value[STATUS_UPDATE_PENDING], "update still pending after the burst boundary");
    drain(0);
    read_open(open);
    scoreboard.final_checks(0, channel.bursts.size() - 1, open);
    check_statistics(open);
  endtask

  // Check the outputs held in reset
  task automatic check_reset_outputs();
    tb_log::check(apb_bus.pready === 1'b0 && apb_bus.pslverr === 1'b0 && apb_bus.prdata === '0,
                  "APB outputs not 0 in reset");
    tb_log::check(stream.tvalid === 1'b0 && stream.tlast === 1'b0 && stream.tuser === 1'b0,
                  "stream controls not 0 in reset");
    tb_log::check(stream.tdata === '0 && stream.tkeep === '0, "stream data not 0 in reset");
    tb_log::check(irq === 1'b0, "o_irq not 0 in reset");
  endtask

  // Reset in mid-burst with an access and a sample in the first cycle after it
  task automatic run_reset();
    real middle;
    logic [31:0] value;
    bit open;
    start_traffic(settings.data_symbols);
    middle = channel.data_time(channel.bursts[0], 0) + channel.bursts[0].data_symbols * settings.sf;
    while (front_end.next_index < middle) wait_cycles(16);
    tb_log::note($sformatf(
                 "reset at sample %0d, %0d reports so far", front_end.next_index, scoreboard.reports
                 ));

    // Hold reset for five cycles with an APB setup phase in the last one
    apb.bus.get();
    @(posedge clk);
    rst_n <= 1'b0;
    for (int held = 0; held < 4; held++) begin
      @(posedge clk);
      // Outputs settle one edge after reset is sampled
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
    tb_log::check(apb_bus.prdata === ID_VALUE, $sformatf(
                  "ID read 0x%08h after reset", apb_bus.prdata));
    apb.idle();
    apb.bus.put();

    // Resume with a fresh configuration
    scoreboard.reset();
    sink.reset();
    registers.read_stat(REG_CTRL, value);
    tb_log::check(value == 0, "CTRL not cleared by reset");
    registers.read_stat(REG_STAT_HANDOFFS, value);
    tb_log::check(value == 0, "HANDOFFS not cleared by reset");
    registers.configure_and_enable(code, settings.data_symbols);
    tb_log::check(front_end.dut_count > 0 && front_end.dut_offset > 0,
                  "sample count did not restart");
    drain(1);
    read_open(open);
    scoreboard.final_checks(1, channel.bursts.size() - 1, open);
    check_statistics(open);
  endtask

  // Discriminator output against a known timing error, DLL off
  task automatic run_scurve();
    logic [31:0] value;
    int file;
    int step = 4;
    int reach = 48;
    int settle = 8 * settings.dump_chips * 2;
    int offset = 0;
    void'($value$plusargs("scurve_step=%d", step));
    void'($value$plusargs("scurve_reach=%d", reach));
    start_traffic(settings.data_symbols);
    do begin
      wait_cycles(64);
      registers.read_stat(REG_STATUS, value);
    end while (value[2:0] != STATE_TRACK && !front_end.done);
    tb_log::check(value[2:0] == STATE_TRACK, "channel never reached TRACK");
    if (value[2:0] != STATE_TRACK) return;
    tb_log::note("finger 0 tracking, sweeping its timing");
    file = $fopen({settings.dir, "scurve.txt"}, "w");
    wait_cycles(settle);

    // Walk down to -reach, then up to +reach in 1/64 chip; each step stays under half a chip
    while (offset > -reach) begin
      apb.write_ok(REG_NUDGE, {22'h0, 2'd0, 8'(-step)});
      offset -= step;
      wait_cycles(settle / 4);
    end
    while (offset <= reach) begin
      wait_cycles(settle);
      registers.read_stat(REG_DISC, value);
      $fdisplay(file, "scurve %0d %0d", offset, $signed(value));
      apb.write_ok(REG_NUDGE, {22'h0, 2'd0, 8'(step)});
      offset += step;
    end
    $fclose(file);
    tb_log::check(!front_end.done, "samples ran out before the sweep ended");
    tb_log::note($sformatf("S-curve of %0d points written", 2 * reach / step + 1));
  endtask

  // Noise only: count finished search rounds by the updates they apply, and level-1 crossings
  task automatic run_noise();
    logic [31:0] value;
    longint rounds = 0;
    longint cells;
    start_traffic(settings.data_symbols);

    // Start counting after the entry to SEARCH, which is a boundary of its own
    do begin
      wait_cycles(4);
      registers.read_stat(REG_STATUS, value);
    end while (value[2:0] == STATE_IDLE);
    while (!front_end.done) begin
      apb.write_ok(REG_UPDATE, 32'h1 << UPDATE_REQUEST);
      do begin
        wait_cycles(16);
        registers.read_stat(REG_STATUS, value);
      end while (value[STATUS_UPDATE_PENDING] && !front_end.done);
      if (!value[STATUS_UPDATE_PENDING]) rounds++;
    end
    wait_cycles(2000);
    cells = rounds * settings.window * 16;
    registers.read_stat(REG_STAT_FALSE_ALARMS, value);
    tb_log::note($sformatf(
                 "noise: %0d search rounds, %0d cells, %0d level-1 crossings, %.3e per cell",
                 rounds,
                 cells,
                 value,
                 cells > 0 ? real'(value) / real'(cells) : 0.0
                 ));
    tb_log::check(rounds > 0, "no search round finished on noise");
    registers.read_stat(REG_STAT_HANDOFFS, value);
    tb_log::check(value == 0, $sformatf(
                  "%0d hand-offs on noise with a level that never passes", value));
  endtask

  // APB error responses and register kinds
  task automatic expect_error(bit write, logic [11:0] address, string why);
    logic [31:0] value;
    bit slverr;
    if (write) apb.write(address, 32'hFFFF_FFFF, slverr);
    else apb.read(address, value, slverr);
    tb_log::check(slverr, $sformatf(
                  "%s of 0x%03h (%s) got no PSLVERR", write ? "write" : "read", address, why));
  endtask

  task automatic expect_value(logic [11:0] address, logic [31:0] expected, string name);
    logic [31:0] value;
    apb.read_ok(address, value);
    tb_log::check(value === expected, $sformatf(
                  "%s reads 0x%08h, expected 0x%08h", name, value, expected));
  endtask

  task automatic expect_rule(int rule);
    logic [31:0] value;
    apb.write_ok(REG_UPDATE, 32'h1 << UPDATE_REQUEST);
    expect_value(REG_CFG_ERROR, 32'(rule), "CFG_ERROR");
    apb.read_ok(REG_IRQ_STATUS, value);
    tb_log::check(value[IRQ_CFG_ERROR], $sformatf(
                  "rule %0d did not raise IRQ_STATUS.CFG_ERROR", rule));
    apb.read_ok(REG_STATUS, value);
    tb_log::check(!value[STATUS_UPDATE_PENDING], $sformatf("illegal set (rule %0d) is pending", rule
                  ));
    apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_CFG_ERROR);
  endtask

  task automatic run_apb();
    logic [31:0] value;
    bit slverr;
    logic [11:0] unmapped[] = '{
        12'h034,
        12'h03C,
        12'h0D0,
        12'h0FC,
        12'h128,
        12'h17C,
        12'h1C4,
        12'h7FC,
        12'hA00,
        12'hFFC
    };
    logic [11:0] read_only[] = '{
        REG_ID,
        REG_STATUS,
        REG_CFG_ERROR,
        REG_AGC_GAIN,
        REG_POWER,
        REG_FREQ,
        REG_DISC,
        REG_BURST_SEQ,
        REG_STAT_HANDOFFS,
        REG_STAT_LOST_BURSTS
    };

    // Reset values
    expect_value(REG_ID, ID_VALUE, "ID");
    expect_value(REG_CTRL, 0, "CTRL");
    expect_value(REG_STATUS, 0, "STATUS");
    expect_value(REG_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_value(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
    expect_value(REG_CFG_ERROR, 0, "CFG_ERROR");
    expect_value(REG_BURST_SEQ, 0, "BURST_SEQ");
    expect_value(REG_MODE, 0, "MODE");
    expect_value(REG_SF, 16, "SF");
    expect_value(REG_CODE_PERIOD, 1023, "CODE_PERIOD");
    expect_value(REG_LFSR_DEGREE, 10, "LFSR_DEGREE");
    expect_value(REG_LFSR_A_POLY, 'h009, "LFSR_A_POLY");
    expect_value(REG_LFSR_A_FILL, 'h3FF, "LFSR_A_FILL");
    expect_value(REG_LFSR_B_POLY, 'h34D, "LFSR_B_POLY");
    expect_value(REG_LFSR_B_FILL, 'h3FF, "LFSR_B_FILL");
    expect_value(REG_FRONTEND, 32'h0400_040A, "FRONTEND");
    expect_value(REG_SEARCH_CENTRE, 0, "SEARCH_CENTRE");
    expect_value(REG_FLL, 32'h0040_0602, "FLL");
    expect_value(REG_AFC, 32'h0000_0705, "AFC");
    expect_value(REG_ACQ, 32'h0401_0010, "ACQ");
    expect_value(REG_ACQ_SCALE, 32'h0000_0108, "ACQ_SCALE");
    expect_value(REG_SLIP, 0, "SLIP");
    for (int l = 0; l < 8; l++)
      expect_value(REG_LEVEL_1 + 12'(4 * l), 32'h0800_0001, $sformatf("LEVEL_%0d", l + 1));
    expect_value(REG_PATH, 32'h2020_0A00, "PATH");
    expect_value(REG_REACQ, 64, "REACQ");
    expect_value(REG_FINGER, 32'h100A_0420, "FINGER");
    expect_value(REG_DUMP, 64, "DUMP");
    expect_value(REG_LOCK, 32'h01F2_0004, "LOCK");
    expect_value(REG_SYMBOL, 32'h0004_0104, "SYMBOL");
    expect_value(REG_UW, 32'h0100_0220, "UW");
    expect_value(REG_DATA_SYMBOLS, 256, "DATA_SYMBOLS");
    for (int w = 0; w < 4; w++) expect_value(REG_UW_PATTERN_0 + 12'(4 * w), 0, "UW_PATTERN");
    for (int s = 0; s < 10; s++)
      expect_value(REG_STAT_HANDOFFS + 12'(4 * s), 0, "statistics counter");
    expect_value(REG_NUDGE, 0, "NUDGE");
    expect_value(REG_CODE, 0, "CODE");
    tb_log::note("reset values checked");

    // Unmapped addresses and read-only registers
    foreach (unmapped[i]) begin
      expect_error(0, unmapped[i], "unmapped");
      expect_error(1, unmapped[i], "unmapped");
    end
    foreach (read_only[i]) expect_error(1, read_only[i], "read-only");
    expect_value(REG_ID, ID_VALUE, "ID after a refused write");
    tb_log::note("unmapped and read-only accesses checked");

    // Byte strobes on a shadow register
    apb.write_ok(REG_SF, 32'hFFFF_FF20, 4'b0001);
    expect_value(REG_SF, 32'h20, "SF after a one-byte write");
    apb.write_ok(REG_SF, 32'd16);

    // Illegal sets raise CFG_ERROR in rule order
    apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_CFG_ERROR);
    apb.write_ok(REG_SF, 32'd3);
    apb.write_ok(REG_LFSR_DEGREE, 32'd1);
    expect_rule(RULE_SF);

    // The W1C write takes effect at the edge that ends its access phase, so look one cycle later
    wait_cycles(1);
    tb_log::check(irq === 1'b0, "o_irq still high after clearing CFG_ERROR");
    apb.write_ok(REG_SF, 32'd16);
    expect_rule(RULE_DEGREE);
    apb.write_ok(REG_LFSR_DEGREE, 32'd10);
    apb.write_ok(REG_ACQ, 32'h0400_4110);
    expect_rule(RULE_WINDOW);
    apb.write_ok(REG_ACQ, 32'h0401_0010);
    tb_log::note("legality rules checked");

    // Request and cancel together leave nothing pending
    apb.write_ok(REG_UPDATE, 32'h3);
    expect_value(REG_UPDATE, 0, "UPDATE after request and cancel");

    // Stored code and pending set while enabled without samples
    apb.write_ok(REG_CODE, 32'h1234_5678);
    apb.write_ok(REG_CODE + 12'h4, 32'h9ABC_DEF0);
    apb.write_ok(REG_CTRL, 32'h1 << CTRL_ENABLE);
    expect_error(1, REG_CODE, "stored code while enabled");
    apb.write_ok(REG_UPDATE, 32'h1 << UPDATE_REQUEST);
    apb.read_ok(REG_STATUS, value);
    tb_log::check(value[STATUS_UPDATE_PENDING],
                  "update not pending on an enabled channel without samples");
    expect_value(REG_UPDATE, 1, "UPDATE while pending");
    apb.write(REG_DATA_SYMBOLS, 32'd100, slverr);
    tb_log::check(slverr, "shadow write while pending got no PSLVERR");
    expect_value(REG_DATA_SYMBOLS, 256, "DATA_SYMBOLS after a refused write");
    apb.write_ok(REG_UPDATE, 32'h1 << UPDATE_CANCEL);
    apb.read_ok(REG_STATUS, value);
    tb_log::check(!value[STATUS_UPDATE_PENDING], "cancel left the update pending");
    apb.write_ok(REG_DATA_SYMBOLS, 32'd100);
    expect_value(REG_DATA_SYMBOLS, 100, "DATA_SYMBOLS after cancel");
    apb.write_ok(REG_CTRL, 32'h0);
    apb.write_ok(REG_CODE, 32'h0);
    expect_value(REG_CODE, 0, "CODE");
    tb_log::note("pending, cancel and stored-code rules checked");
  endtask

  `include "tb_top_random.svh"
  `include "tb_top_events.svh"

  initial begin
    settings = new();
    settings.read_plusargs();
    void'($urandom(settings.seed));
    if (settings.test == "random") draw_random();
    settings.show();
    build();
    if (settings.test == "random") draw.derive_mag_shift(code);

    // Plan the bursts and write the truth
    if (settings.test == "apb") channel.total_samples = 0;
    else if (settings.test == "random") begin
      scoreboard.freq_excused = draw.short_corner_unpromised();
      plan_random();
    end else if (settings.test == "event") plan_event();
    else plan(settings.bursts, settings.later_data);
    channel.write_truth({settings.dir, "chan_truth.txt"}, code);
    front_end.open({settings.dir, "chan_samples.txt"});
    front_end.paused = 1;
    watchdog_limit = settings.max_cycles > 0 ? settings.max_cycles
        : longint'(channel.total_samples / settings.rate) * 2 + 8 * longint'(settings.drain_cycles) + 200000;
    tb_log::note($sformatf(
                 "%0d bursts over %0d samples, watchdog at %0d cycles",
                 channel.bursts.size(),
                 channel.total_samples,
                 watchdog_limit
                 ));

    apb_bus.psel = 1'b0;
    apb_bus.penable = 1'b0;
    apb_bus.pwrite = 1'b0;
    apb_bus.paddr = '0;
    apb_bus.pwdata = '0;
    apb_bus.pstrb = '0;
    apb_bus.pprot = '0;
    fork
      front_end.run();
      sink.run();
      scoreboard.run();
    join_none
    reset_dut(8);
    wait_cycles(2);

    case (settings.test)
      "burst": run_bursts();
      "stall": run_stall();
      "update": run_update();
      "reset": run_reset();
      "apb": run_apb();
      "scurve": run_scurve();
      "random": run_random();
      "noise": run_noise();
      "event": run_event();
      default: tb_log::fail($sformatf("unknown test %s", settings.test));
    endcase

    front_end.close();
    if (front_end.clipped > 0)
      tb_log::note($sformatf("%0d sample rails clipped", front_end.clipped));
    tb_log::verdict();
    $finish;
  end
endmodule
