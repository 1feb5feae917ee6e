// Acquisition engine testbench

module tb_acq;
  import snf_pkg::*;

  localparam int START_SHORT = 16;
  localparam int START_LONG = 576;
  localparam int MAX_REF_LATENCY = 64;
  localparam real PI = 3.14159265358979;

  // Settings
  int segments = 4;
  int window = 64;
  int dwells = 4;
  int in_shift = 6;
  int mag_shift = 10;
  int period = 1023;
  int runs = 1;
  int new_round = 0;
  int verify = 0;
  int abort_first = 0;
  int ref_latency = 1;
  int gap_pct = 0;
  int cmd_index = 2200;
  int target_offset = 20;
  int sf = 4096;
  int generator_start = 0;
  int cycle_limit = 200000;
  real ppm = 0.0;
  real doppler = 0.0;
  real amplitude = 200.0;
  real noise_sigma = 200.0;
  string mode = "periodic";
  string dir = ".";

  // Bench state
  int checks = 0;
  int errors = 0;
  int cycle = 0;
  int run_number = 0;
  int fd_stim;
  int fd_rtl;
  bit recording = 0;
  bit code[];
  real chip_origin;
  longint unsigned sample_count = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid = 1'b0;
  sample_t sample = '0;
  logic [INDEX_W-1:0] index = '0;
  cfg_t cfg = '0;
  acq_cmd_t cmd = '0;
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  logic abort = 1'b0;
  logic ref_req;
  ref_chips_t ref_chips = '0;
  code_chip_t ref_code = '0;
  acq_result_t result;

  always #1 clk = ~clk;

  snf_acq u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (valid),
      .i_sample   (sample),
      .i_index    (index),
      .i_cfg      (cfg),
      .i_cmd      (cmd),
      .i_cmd_valid(cmd_valid),
      .o_cmd_ready(cmd_ready),
      .i_abort    (abort),
      .o_ref_req  (ref_req),
      .i_ref      (ref_chips),
      .i_ref_code (ref_code),
      .o_result   (result)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("[%0d] ERROR: %s", cycle, what);
    end
  endtask

  function automatic int wrap(input longint value, input int modulus);
    longint r = value % longint'(modulus);
    return int'((r < 0) ? r + longint'(modulus) : r);
  endfunction

  // Acquisition generator model: two chips per request, epoch is the next chip
  int generator_phase;
  logic [MAX_REF_LATENCY-1:0] pipe_valid = '0;
  logic [1:0] pipe_chips[MAX_REF_LATENCY];

  assign ref_code.epoch = CODE_PHASE_W'(generator_phase);

  always @(posedge clk) begin
    if (rst_n && ref_req) begin
      pipe_chips[0]   <= {code[(generator_phase+1)%period], code[generator_phase]};
      generator_phase <= (generator_phase + 2) % period;
    end
    for (int i = 1; i < MAX_REF_LATENCY; i++) pipe_chips[i] <= pipe_chips[i-1];
    pipe_valid <= {pipe_valid[MAX_REF_LATENCY-2:0], rst_n && ref_req};
  end

  assign ref_chips.valid = pipe_valid[ref_latency-1];
  assign ref_chips.chips = pipe_chips[ref_latency-1];

  // Received chips at two samples per chip with a rate offset, carrier and noise
  function automatic real gauss();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic sample_t make_sample(input longint unsigned n);
    real phase = chip_origin + real'(n) * (1.0 + ppm * 1.0e-6) / 2.0;
    int chip = wrap(longint'($floor(phase)), period);
    real sign = code[chip] ? -1.0 : 1.0;
    real angle = 2.0 * PI * doppler * real'(n) / 2048.0;
    real re = amplitude * sign * $cos(angle) + noise_sigma * gauss();
    real im = amplitude * sign * $sin(angle) + noise_sigma * gauss();
    int re_q = (re > 2047.0) ? 2047 : (re < -2048.0) ? -2048 : int'(re);
    int im_q = (im > 2047.0) ? 2047 : (im < -2048.0) ? -2048 : int'(im);
    sample_t s;
    s.re = SAMPLE_W'(re_q);
    s.im = SAMPLE_W'(im_q);
    return s;
  endfunction

  // Offset where the chip r[M-1] of a dwell lies, for a dwell start and reference phase
  function automatic real expected_offset(input longint start, input int ref_phase);
    real span = 2.0 * real'(period) / (1.0 + ppm * 1.0e-6);
    real chip = real'(ref_phase + segments * ACQ_SEGMENT_CHIPS - 1) + 0.25 - chip_origin;
    real offset = 2.0 * chip / (1.0 + ppm * 1.0e-6) - real'(start);
    while (offset < 0.0) offset += span;
    while (offset >= span) offset -= span;
    return offset;
  endfunction

  // Sample source
  always @(posedge clk) begin
    if (rst_n && ($urandom_range(99) >= gap_pct)) begin
      automatic sample_t s = make_sample(sample_count);
      valid  <= 1'b1;
      sample <= s;
      index  <= INDEX_W'(sample_count);
      $fdisplay(fd_stim, "sample %0d %0d %0d", sample_count, int'(s.re), int'(s.im));
      sample_count++;
    end else begin
      valid <= 1'b0;
      index <= INDEX_W'(sample_count);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > cycle_limit) begin
      $display("TEST FAILED: watchdog, %0d cycles", cycle);
      $finish;
    end
  end

  // Dwell records of the current run
  longint dwell_start[$];
  int dwell_ref[$];
  int dwell_move[$];
  longint step_index[$];
  longint fft_lines = 0;
  int cell_energy[][ACQ_BINS];
  bit cell_seen[];
  int slip_fraction;

  always @(posedge clk) begin
    if (rst_n && u_dut.dwell_begin) begin
      dwell_start.push_back(longint'(u_dut.eval_index));
      dwell_ref.push_back(int'(u_dut.ref_phase));
      if (recording) begin
        $fdisplay(fd_rtl, "dwell %0d start %0d ref %0d", dwell_start.size() - 1, u_dut.eval_index,
                  u_dut.ref_phase);
      end
    end
    if (rst_n && u_dut.step) step_index.push_back(longint'(u_dut.eval_index));
    if (rst_n && u_dut.fft_valid) begin
      automatic longint n = step_index.pop_front();
      if (recording) begin
        string line;
        line = $sformatf("fft %0d", n);
        for (int k = 0; k < ACQ_BINS; k++) begin
          line = {line, $sformatf(" %0d %0d", u_dut.fft_re[k], u_dut.fft_im[k])};
        end
        $fdisplay(fd_rtl, "%s", line);
        fft_lines++;
      end
    end
    if (rst_n && u_dut.final_valid) begin
      automatic int o = int'(u_dut.final_offset);
      check(o < window && !cell_seen[o], $sformatf("final word for offset %0d out of order", o));
      if (o < window) begin
        cell_seen[o] = 1'b1;
        for (int k = 0; k < ACQ_BINS; k++) cell_energy[o][k] = int'(u_dut.final_energy[k]);
      end
    end
  end

  // Streaming peak list from the final cells
  task automatic expected_peaks(output peak_t [NUM_PEAKS-1:0] list);
    list = '0;
    for (int o = 0; o < window; o++) begin
      int best = cell_energy[o][0];
      int bin = 0;
      int near = -1;
      int place = NUM_PEAKS;
      if (mode != "path") begin
        for (int k = 1; k < ACQ_BINS; k++) begin
          if (cell_energy[o][k] > best) begin
            best = cell_energy[o][k];
            bin  = k;
          end
        end
      end
      for (int i = 0; i < NUM_PEAKS; i++) begin
        if (list[i].valid && o - int'(list[i].location.offset) <= 2) near = i;
      end
      if (near >= 0 && best <= int'(list[near].energy)) continue;
      if (near >= 0) begin
        for (int i = near; i < NUM_PEAKS - 1; i++) list[i] = list[i+1];
        list[NUM_PEAKS-1] = '0;
      end
      for (int i = NUM_PEAKS - 1; i >= 0; i--) begin
        if (!list[i].valid || best > int'(list[i].energy)) place = i;
      end
      if (place == NUM_PEAKS) continue;
      for (int i = NUM_PEAKS - 1; i > place; i--) list[i] = list[i-1];
      list[place].valid = 1'b1;
      list[place].energy = ACQ_CELL_W'(best);
      list[place].location.offset = OFFSET_W'(o);
      list[place].location.bin = BIN_W'(bin);
    end
  endtask

  // Largest cell around a location, earlier offset then lower bin on a tie
  function automatic peak_t expected_capture(input cell_t location);
    peak_t best = '0;
    for (int o = int'(location.offset) - 1; o <= int'(location.offset) + 1; o++) begin
      int near_bins[3];
      if (o < 0 || o >= window) continue;
      near_bins[0] = wrap(longint'(location.bin) - 1, ACQ_BINS);
      near_bins[1] = int'(location.bin);
      near_bins[2] = wrap(longint'(location.bin) + 1, ACQ_BINS);
      if (location.bin == '0) near_bins = '{0, 1, ACQ_BINS - 1};
      if (location.bin == '1) near_bins = '{0, ACQ_BINS - 2, ACQ_BINS - 1};
      foreach (near_bins[b]) begin
        if (!best.valid || cell_energy[o][near_bins[b]] > int'(best.energy)) begin
          best.valid = 1'b1;
          best.energy = ACQ_CELL_W'(cell_energy[o][near_bins[b]]);
          best.location.offset = OFFSET_W'(o);
          best.location.bin = BIN_W'(near_bins[b]);
        end
      end
    end
    return best;
  endfunction

  // Window moves from the slip integral
  function automatic int next_move();
    int sum = slip_fraction + int'($signed(cfg.acq_slip));
    slip_fraction = sum & 'sh00FF_FFFF;
    if (sum >= 'sh0100_0000) return 1;
    if (sum < 0) return -1;
    return 0;
  endfunction

  // Issue one run and follow it to its result
  task automatic do_run(input bit last, input acq_run_e run_mode, input bit round,
                        input bit aborted, input cell_t [NUM_PEAKS-1:0] locations,
                        input logic [NUM_PEAKS-1:0] mask, input int start_latency,
                        output longint accept_index);
    int done_count = 0;
    recording = last;
    dwell_start.delete();
    dwell_ref.delete();
    dwell_move.delete();
    step_index.delete();
    foreach (cell_seen[o]) cell_seen[o] = 1'b0;
    slip_fraction = 'sh0080_0000;

    cmd = '0;
    cmd.mode = run_mode;
    cmd.dwells = ACQ_DWELLS_W'(dwells);
    cmd.new_round = round;
    cmd.verify_mask = mask;
    cmd.verify_location = locations;
    cmd_valid <= 1'b1;
    do @(posedge clk); while (!cmd_ready);
    accept_index = longint'(index);
    cmd_valid <= 1'b0;
    $display("[%0d] run %0d: %s accepted at index %0d", cycle, run_number, run_mode.name(),
             accept_index);

    if (aborted) begin
      repeat (START_LONG + window * 2) @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      step_index.delete();
      repeat (40) begin
        @(posedge clk);
        check(!result.done, "done after an abort");
      end
      $display("[%0d] run %0d: aborted after %0d dwells", cycle, run_number, dwell_start.size());
      run_number++;
      return;
    end

    while (done_count == 0) begin
      @(posedge clk);
      if (result.done) done_count++;
      else check(!cmd_ready, "o_cmd_ready high during a run");
    end
    @(posedge clk);
    check(!result.done, "done longer than one cycle");

    // Sequence of dwells
    check(dwell_start.size() == dwells, $sformatf("%0d dwells seen", dwell_start.size()));
    check(dwell_start[0] == accept_index + longint'(start_latency), $sformatf(
          "first dwell at %0d, expected %0d", dwell_start[0], accept_index + longint'(start_latency)
          ));
    for (int d = 1; d < dwell_start.size(); d++) begin
      int move = next_move();
      check(dwell_start[d] - dwell_start[d-1] == longint'(window) + longint'(move), $sformatf(
            "dwell %0d starts %0d after dwell %0d, expected %0d",
            d,
            dwell_start[d] - dwell_start[d-1],
            d - 1,
            window + move
            ));
      if (mode == "periodic") begin
        check(dwell_ref[d] == (dwell_ref[d-1] + window / 2) % period, $sformatf(
              "dwell %0d ref %0d after %0d", d, dwell_ref[d], dwell_ref[d-1]));
      end else begin
        check(dwell_ref[d] == dwell_ref[0], $sformatf("dwell %0d ref %0d moved", d, dwell_ref[d]));
      end
    end
    if (mode == "triggered") check(dwell_ref[0] == 0, "triggered reference not at phase 0");

    // Result fields
    check(!$isunknown(result), "X on the result");
    check(result.mode == run_mode, "result mode");
    check(longint'(result.dwell_start) == dwell_start[$], "result dwell_start");
    check(int'(result.ref_phase) == dwell_ref[$], "result ref_phase");
    foreach (cell_seen[o]) check(cell_seen[o], $sformatf("no final word for offset %0d", o));
    $display("[%0d] run %0d: done, last dwell at %0d ref %0d, noise %0d", cycle, run_number,
             dwell_start[$], dwell_ref[$], result.noise_sum);
    run_number++;
  endtask

  // Check the peak list, noise and captures against the final cells
  task automatic check_results(input bit verify_run, input cell_t [NUM_PEAKS-1:0] locations,
                               input logic [NUM_PEAKS-1:0] mask);
    longint noise = 0;
    peak_t [NUM_PEAKS-1:0] list;
    for (int o = 0; o < window; o++)
      for (int k = 0; k < ACQ_BINS; k++) noise += longint'(cell_energy[o][k]);
    check(longint'(result.noise_sum) == (noise & 64'hFFFF_FFFF), $sformatf(
          "noise %0d, cells sum to %0d", result.noise_sum, noise));
    if (verify_run) begin
      for (int i = 0; i < NUM_PEAKS; i++) begin
        peak_t want = mask[i] ? expected_capture(locations[i]) : '0;
        check(result.peak[i] == want, $sformatf(
              "capture %0d: %p, expected %p", i, result.peak[i], want));
      end
    end
    expected_peaks(list);
    for (int i = 0; i < NUM_PEAKS; i++) begin
      peak_t got = verify_run ? u_dut.u_peaks.list_r[i] : result.peak[i];
      check(got == list[i], $sformatf("peak %0d: %p, expected %p", i, got, list[i]));
    end
  endtask

  // Result lines for the checker
  task automatic write_results(input bit verify_run, input logic [NUM_PEAKS-1:0] mask);
    for (int o = 0; o < window; o++) begin
      string line = $sformatf("cell %0d", o);
      for (int k = 0; k < ACQ_BINS; k++) line = {line, $sformatf(" %0d", cell_energy[o][k])};
      $fdisplay(fd_rtl, "%s", line);
    end
    for (int i = 0; i < NUM_PEAKS; i++) begin
      peak_t peak = verify_run ? u_dut.u_peaks.list_r[i] : result.peak[i];
      $fdisplay(fd_rtl, "peak %0d %0d %0d %0d %0d", i, peak.valid, peak.energy,
                peak.location.offset, peak.location.bin);
      if (verify_run && mask[i]) begin
        $fdisplay(fd_rtl, "capture %0d %0d %0d %0d %0d", i, result.peak[i].valid,
                  result.peak[i].energy, result.peak[i].location.offset,
                  result.peak[i].location.bin);
      end
    end
    $fdisplay(fd_rtl, "noise %0d", result.noise_sum);
  endtask

  // Signal found where the code timing puts it, at the alias nearest the strongest cell
  task automatic check_signal(input peak_t peak);
    real span = 2.0 * real'(period) / (1.0 + ppm * 1.0e-6);
    real want = expected_offset(dwell_start[$], dwell_ref[$]);
    real miss;
    int  bin = int'(peak.location.bin);
    int  bin_offset = (bin >= ACQ_BINS / 2) ? bin - ACQ_BINS : bin;
    // Accept the main lobe, which widens as fewer segments are used
    real bin_reach = (segments >= 16) ? 0.5 : 8.0 / real'(segments);
    while (want + span / 2.0 < real'(peak.location.offset)) want += span;
    while (want - span / 2.0 > real'(peak.location.offset)) want -= span;
    miss = real'(peak.location.offset) - want;
    if (want < -1.5 || want > real'(window) + 0.5) begin
      $display("ERROR: signal expected at offset %0.1f, outside the window", want);
      errors++;
      return;
    end
    check(peak.valid && miss > -1.5 && miss < 1.5, $sformatf(
          "strongest cell at offset %0d, signal at %0.2f", peak.location.offset, want));
    if (mode != "path") begin
      check(
          (real'(bin_offset) - doppler <= bin_reach) && (doppler - real'(bin_offset) <= bin_reach),
          $sformatf("strongest cell in bin %0d, carrier at %0.1f bins", bin, doppler));
    end
    $display("[%0d] signal: offset %0d bin %0d energy %0d (expected offset %0.2f)", cycle,
             peak.location.offset, bin, peak.energy, want);
  endtask

  initial begin
    longint accept_index;
    longint previous_start;
    int previous_ref;
    automatic cell_t [NUM_PEAKS-1:0] locations = '0;
    automatic logic [NUM_PEAKS-1:0] mask = '0;
    automatic int unsigned seed = 1;
    int start_latency;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("segments=%d", segments));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("dwells=%d", dwells));
    void'($value$plusargs("in_shift=%d", in_shift));
    void'($value$plusargs("mag_shift=%d", mag_shift));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("runs=%d", runs));
    void'($value$plusargs("new_round=%d", new_round));
    void'($value$plusargs("verify=%d", verify));
    void'($value$plusargs("abort_first=%d", abort_first));
    void'($value$plusargs("ref_latency=%d", ref_latency));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("cmd_index=%d", cmd_index));
    void'($value$plusargs("target_offset=%d", target_offset));
    void'($value$plusargs("sf=%d", sf));
    void'($value$plusargs("generator_start=%d", generator_start));
    void'($value$plusargs("cycles=%d", cycle_limit));
    void'($value$plusargs("ppm=%f", ppm));
    void'($value$plusargs("doppler=%f", doppler));
    void'($value$plusargs("amplitude=%f", amplitude));
    void'($value$plusargs("noise=%f", noise_sigma));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("dir=%s", dir));
    $display("tb_acq: seed %0d, M %0d N %0d K %0d P %0d mode %s, %0d runs, %0.0f ppm, gaps %0d%%",
             seed, segments * ACQ_SEGMENT_CHIPS, window, dwells, period, mode, runs, ppm, gap_pct);

    // Code, configuration and stimulus header
    code = new[period];
    foreach (code[i]) code[i] = 1'($urandom_range(1));
    cell_energy = new[window];
    cell_seen = new[window];
    generator_phase = (mode == "triggered") ? 0 : generator_start % period;
    cfg.triggered = (mode == "triggered");
    cfg.sf = SF_W'(sf);
    cfg.code_period = CODE_PHASE_W'(period);
    cfg.acq_segments = 5'(segments);
    cfg.acq_window = 12'(window);
    cfg.acq_in_shift = 4'(in_shift);
    cfg.acq_mag_shift = 5'(mag_shift);
    cfg.acq_slip = $rtoi(-ppm * 1.0e-6 * real'(window) * 16777216.0);

    // Place the signal at the target offset of the first dwell of the first full run
    start_latency = START_LONG;
    chip_origin = real'(generator_phase + segments * ACQ_SEGMENT_CHIPS - 1) + 0.25 -
        real'(cmd_index + start_latency + target_offset) * (1.0 + ppm * 1.0e-6) / 2.0;

    fd_stim = $fopen({dir, "/acq_stim.txt"}, "w");
    fd_rtl = $fopen({dir, "/acq_rtl.txt"}, "w");
    if (fd_stim == 0 || fd_rtl == 0) begin
      $display("TEST FAILED: cannot open output files in %s", dir);
      $finish;
    end
    begin
      automatic string line = "code ";
      foreach (code[i]) line = {line, code[i] ? "1" : "0"};
      $fwrite(fd_stim, "cfg segments %0d window %0d in_shift %0d mag_shift %0d", segments, window,
              in_shift, mag_shift);
      $fwrite(fd_stim, " mode %s period %0d dwells %0d slip %0d\n", mode, period, dwells,
              cfg.acq_slip);
      $fdisplay(fd_stim, "%s", line);
    end

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    wait (sample_count >= longint'(cmd_index));

    // Runs
    for (int r = 0; r < runs; r++) begin
      automatic bit last = (r == runs - 1);
      automatic bit verify_run = last && (verify != 0);
      automatic bit round = (r > 0) && (new_round != 0);
      automatic bit aborted = (r == 0) && (abort_first != 0);
      automatic
      acq_run_e
      run_mode = (mode == "path") ? ACQ_RUN_PATH : verify_run ? ACQ_RUN_VERIFY : ACQ_RUN_SEARCH;
      automatic bit reuse = (r > 0) && !(r == 1 && abort_first != 0) && (mode != "path");
      automatic longint gap = 0;

      start_latency = (!reuse || (round && mode == "periodic")) ? START_LONG : START_SHORT;
      if (verify_run) begin
        // Keep each candidate on its hypothesis across the gap between the runs
        gap = longint'(index) + longint'(START_SHORT) - previous_start - longint'(window);
        for (int i = 0; i < NUM_PEAKS; i++) begin
          automatic longint o = longint'(result.peak[i].location.offset) - gap;
          mask[i] = result.peak[i].valid && o >= 0 && o < longint'(window);
          locations[i].offset = OFFSET_W'(o);
          locations[i].bin = result.peak[i].location.bin;
          if (mask[i]) $fdisplay(fd_stim, "verify %0d %0d %0d", i, o, locations[i].bin);
        end
      end
      do_run(last, run_mode, round, aborted, locations, mask, start_latency, accept_index);
      if (aborted) continue;

      // Reference carried over from the previous run
      if (reuse && mode == "periodic") begin
        automatic int want = (previous_ref + (round ? window : window / 2)) % period;
        check(dwell_ref[0] == want, $sformatf(
              "run %0d starts at ref %0d, expected %0d", r, dwell_ref[0], want));
      end else if (reuse) begin
        check(dwell_ref[0] == previous_ref, "held reference changed");
      end
      previous_start = dwell_start[$];
      previous_ref   = dwell_ref[$];
      check(step_index.size() == 0, "steps without an FFT output");
      check_results(verify_run, locations, mask);
      if (last) begin
        write_results(verify_run, mask);
        if (amplitude > 0.0 && !(verify_run && !mask[0])) check_signal(result.peak[0]);
      end
    end

    $fclose(fd_stim);
    $fclose(fd_rtl);
    $display("tb_acq: %0d fft lines, %0d samples, %0d cycles", fft_lines, sample_count, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
