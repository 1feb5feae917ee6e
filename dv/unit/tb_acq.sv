// Acquisition engine testbench

module tb_acq;
  import snf_pkg::*;

  localparam int START_SHORT = 16;
  localparam int START_LONG = 576;
  localparam int MAX_REF_LATENCY = 64;
  localparam real PI = 3.14159265358979;

  // How a run takes over from the run before
  localparam int HOW_IDLE = 0;
  localparam int HOW_HOLD = 1;
  localparam int HOW_ADVANCE = 2;
  localparam int HOW_EXTRA = 3;

  // Settings
  string scenario = "runs";
  int segments = 4;
  int window = 64;
  int dwells = 4;
  int in_shift = 6;
  int mag_shift = 10;
  int period = 1023;
  int runs = 1;
  int rounds = 4;
  int target_round = 0;
  int new_round = 0;
  int verify = 0;
  int verify_dwells = 2;
  int queue_at_offset = 0;
  int abort_first = 0;
  int ref_latency = 1;
  int gap_pct = 0;
  int cmd_index = 2200;
  int target_offset = 20;
  int sf = 4096;
  int data = 0;
  int path_delay = 0;
  int timed = 0;
  int timed_extra = 100;
  int whole = 0;
  int generator_start = 0;
  // Symbol phase command on GEN_ACQ: chips it moves chip_in_sym by, at the start of which dwell
  int frame_move = 0;
  int frame_move_dwell = -1;
  int cycle_limit = 200000;
  real path_gain = 0.0;
  real ppm = 0.0;
  real doppler = 0.0;
  real amplitude = 200.0;
  real noise_sigma = 200.0;
  int sample_every = 1;
  int exact = 0;
  string pulse = "square";
  string mode = "periodic";
  string dir = ".";

  // Bench state
  int checks = 0;
  int errors = 0;
  int cycle = 0;
  int fd_stim;
  int fd_rtl;
  bit code[];
  real chip_origin;
  longint unsigned sample_count = 0;
  // Samples sent since the start of the simulation, which set the phase of the signal on the air
  longint unsigned air_count = 0;
  int length;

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

  function automatic longint floor_div(input longint value, input longint divisor);
    longint q = value / divisor;
    if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) q--;
    return q;
  endfunction

  // Acquisition generator model: two chips per request, epoch is the next chip. The count is
  // the chip number without the period wrap, so the chip-in-symbol counter follows it.
  longint generator_count;
  int frame_shift = 0;
  logic [MAX_REF_LATENCY-1:0] pipe_valid = '0;
  logic [1:0] pipe_chips[MAX_REF_LATENCY];

  assign ref_code.epoch = CODE_PHASE_W'(wrap(generator_count, period));
  assign ref_code.chip_in_sym = SF_W'(wrap(generator_count + longint'(frame_shift), sf));

  always @(posedge clk) begin
    if (rst_n && ref_req) begin
      pipe_chips[0] <= {code[wrap(generator_count+1, period)], code[wrap(generator_count, period)]};
      generator_count <= generator_count + 2;
    end
    for (int i = 1; i < MAX_REF_LATENCY; i++) pipe_chips[i] <= pipe_chips[i-1];
    pipe_valid <= {pipe_valid[MAX_REF_LATENCY-2:0], rst_n && ref_req};
  end

  assign ref_chips.valid = pipe_valid[ref_latency-1];
  assign ref_chips.chips = pipe_chips[ref_latency-1];

  // Received chips at two samples per chip with a rate offset, carrier, data, a second path
  // and noise
  function automatic real gauss();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic real chip_value(input longint chip);
    bit value = code[wrap(chip, period)];
    if (data != 0) begin
      longint symbol = floor_div(chip, longint'(sf));
      longint mixed = (symbol * 64'd2654435761) >>> 13;
      value ^= mixed[0];
    end
    return value ? -1.0 : 1.0;
  endfunction

  // Chip waveform at a phase in chips. A square chip holds its value for the whole chip. A
  // centred chip peaks at its integer phase and ramps linearly to its neighbours, so a sample
  // that falls on that phase is the only one to see the whole chip.
  function automatic real pulse_value(input real phase);
    longint chip = longint'($floor(phase));
    real fraction = phase - real'(chip);
    if (pulse != "centred") return chip_value(chip);
    return (1.0 - fraction) * chip_value(chip) + fraction * chip_value(chip + 1);
  endfunction

  function automatic sample_t make_sample(input longint unsigned n);
    real phase = chip_origin + real'(n) * (1.0 + ppm * 1.0e-6) / 2.0;
    longint chip = longint'($floor(phase));
    real sign = pulse_value(phase);
    real echo = (path_gain != 0.0) ? path_gain * chip_value(chip - longint'(path_delay)) : 0.0;
    real angle = 2.0 * PI * doppler * real'(n) / 2048.0;
    real re = amplitude * (sign + echo) * $cos(angle) + noise_sigma * gauss();
    real im = amplitude * (sign + echo) * $sin(angle) + noise_sigma * gauss();
    int re_q = (re > 2047.0) ? 2047 : (re < -2048.0) ? -2048 : int'(re);
    int im_q = (im > 2047.0) ? 2047 : (im < -2048.0) ? -2048 : int'(im);
    sample_t s;
    s.re = SAMPLE_W'(re_q);
    s.im = SAMPLE_W'(im_q);
    return s;
  endfunction

  // Put the target sample a quarter chip into a square chip, so both of its samples see the
  // whole chip, and on the peak of a centred chip
  function automatic real chip_shift();
    return (pulse == "centred") ? 0.0 : 0.25;
  endfunction

  // Offset where the chip r[M-1] of a dwell lies, for a dwell start and reference phase
  function automatic real expected_offset(input longint start, input int ref_phase);
    real span = 2.0 * real'(period) / (1.0 + ppm * 1.0e-6);
    real chip = real'(ref_phase + length - 1) + chip_shift() - chip_origin;
    real offset = 2.0 * chip / (1.0 + ppm * 1.0e-6) - real'(start);
    while (offset < 0.0) offset += span;
    while (offset >= span) offset -= span;
    return offset;
  endfunction

  // Sample source
  always @(posedge clk) begin
    if (rst_n && (cycle % sample_every == 0) && ($urandom_range(99) >= gap_pct)) begin
      automatic sample_t s = make_sample(air_count);
      valid  <= 1'b1;
      sample <= s;
      index  <= INDEX_W'(sample_count);
      $fdisplay(fd_stim, "sample %0d %0d %0d", sample_count, int'(s.re), int'(s.im));
      sample_count++;
      air_count++;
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

  // Runs as the bench expects them: each command, queued command and streamed round
  acq_run_e run_mode[$];
  int run_how[$];
  int run_dwells[$];
  int run_seen[$];
  bit run_stream[$];
  int complete_runs[$];
  bit idle_start = 1'b0;
  bit queued = 1'b0;
  bit queued_now = 1'b0;
  int queued_how;
  acq_run_e queued_mode;
  int queued_dwells;
  acq_run_e next_mode;
  int next_dwells;
  bit next_stream;
  int next_how;

  // Dwell records
  longint dwell_start[$];
  int dwell_ref[$];
  int dwell_run[$];
  int dwell_number[$];
  longint step_index[$];
  longint fft_lines = 0;
  // Requantization shift last written for the checker
  int filter_shift = -1;

  // Final cells, one group of N words per result
  int group_cells[$];
  int group_fill = 0;
  int groups = 0;
  int results_seen = 0;
  acq_result_t results[$];
  peak_t [NUM_PEAKS-1:0] lists[$];
  bit done_r = 1'b0;

  function automatic int current_run();
    return run_mode.size() - 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_dut.u_seq.dwell_begin) begin
      automatic int r = current_run();
      automatic bit new_run;
      // A run begins after a start from idle, after the last dwell of the run before, or at the
      // first dwell boundary after a verify was queued behind a search
      new_run = idle_start || (r >= 0 && run_seen[r] == run_dwells[r]) || (queued && queued_now);
      check(new_run == (u_dut.u_seq.dwell_r == '0), $sformatf(
            "dwell counter %0d where the bench expects %s",
            u_dut.u_seq.dwell_r,
            new_run ? "a new run" : "the next dwell"
            ));
      if (new_run) begin
        if (idle_start) begin
          run_mode.push_back(next_mode);
          run_how.push_back(HOW_IDLE);
          run_dwells.push_back(next_dwells);
          run_stream.push_back(next_stream);
        end else if (queued) begin
          run_mode.push_back(queued_mode);
          run_how.push_back(queued_how);
          run_dwells.push_back(queued_dwells);
          run_stream.push_back(1'b0);
          queued = 1'b0;
        end else begin
          check(run_stream[r], "a run began after a run that does not stream");
          run_mode.push_back(run_mode[r]);
          run_how.push_back(HOW_HOLD);
          run_dwells.push_back(run_dwells[r]);
          run_stream.push_back(1'b1);
        end
        run_seen.push_back(0);
        idle_start = 1'b0;
        r = current_run();
        $fdisplay(fd_rtl, "run %0d mode %s how %0d dwells %0d", r, run_mode[r].name(), run_how[r],
                  run_dwells[r]);
      end
      dwell_start.push_back(longint'(u_dut.eval_index));
      dwell_ref.push_back(int'(u_dut.ref_phase));
      dwell_run.push_back(r);
      dwell_number.push_back(run_seen[r]);
      $fdisplay(fd_rtl, "dwell %0d %0d start %0d ref %0d", r, run_seen[r], u_dut.eval_index,
                u_dut.ref_phase);
      // Move the symbol flags as a frame command of the symbol unit would, leaving the code alone
      if (run_seen[r] == frame_move_dwell && frame_shift == 0 && frame_move != 0) begin
        frame_shift = frame_move;
        $display("[%0d] chip_in_sym of GEN_ACQ moved by %0d chips at dwell %0d", cycle, frame_move,
                 frame_move_dwell);
      end
      run_seen[r]++;
      // A run that reached its last dwell gives a result unless it is aborted
      if (run_seen[r] == run_dwells[r]) complete_runs.push_back(r);
    end
    if (rst_n && u_dut.step) step_index.push_back(longint'(u_dut.eval_index));
    if (rst_n && u_dut.in_valid_r && int'(u_dut.u_filter.i_in_shift) != filter_shift) begin
      filter_shift = int'(u_dut.u_filter.i_in_shift);
      $fdisplay(fd_rtl, "shift %0d %0d", u_dut.in_index_r, filter_shift);
    end
    if (rst_n && u_dut.fft_valid) begin
      automatic longint n = step_index.pop_front();
      string line;
      line = $sformatf("fft %0d", n);
      for (int k = 0; k < ACQ_BINS; k++) begin
        line = {line, $sformatf(" %0d %0d", u_dut.fft_re[k], u_dut.fft_im[k])};
      end
      $fdisplay(fd_rtl, "%s", line);
      fft_lines++;
    end
    if (rst_n && u_dut.final_valid) begin
      automatic int o = int'(u_dut.final_offset);
      check(o == group_fill, $sformatf("final word for offset %0d, expected %0d", o, group_fill));
      for (int k = 0; k < ACQ_BINS; k++) group_cells.push_back(int'(u_dut.final_energy[k]));
      group_fill++;
      if (group_fill == window) begin
        group_fill = 0;
        groups++;
      end
    end
    if (rst_n && result.done) begin
      results.push_back(result);
      lists.push_back(u_dut.u_peaks.list_out);
      results_seen++;
    end
    if (rst_n) check(!(done_r && result.done), "done longer than one cycle");
    done_r = rst_n && result.done;
  end

  function automatic int cell_at(input int group, input int offset, input int bin);
    return group_cells[(group*window+offset)*ACQ_BINS+bin];
  endfunction

  // A path run with one symbol in every segment: SF of 4 to 64, a power of two dividing N/2
  function automatic bit slot_path();
    return mode == "path" && whole == 0 && (sf == 4 || sf == 8 || sf == 16 || sf == 32 || sf == 64) &&
        ((window / 2) % sf == 0);
  endfunction

  // Cell as the peak list sees it, the mean of the 16 bins in such a run
  function automatic int list_cell(input int group, input int offset, input int bin,
                                   input bit slots);
    int sum = 0;
    if (!slots) return cell_at(group, offset, bin);
    for (int k = 0; k < ACQ_BINS; k++) sum += cell_at(group, offset, k);
    return sum / 16;
  endfunction

  // Streaming peak list from the final cells
  task automatic expected_peaks(input int group, input bit path_run,
                                output peak_t [NUM_PEAKS-1:0] list);
    int run_first[NUM_PEAKS] = '{default: 0};
    int run_last[NUM_PEAKS] = '{default: 0};
    bit slots = path_run && slot_path();
    list = '0;
    for (int o = 0; o < window; o++) begin
      int best = list_cell(group, o, 0, slots);
      int bin = 0;
      int near = -1;
      int extend = -1;
      int place = NUM_PEAKS;
      longint bin_sum = 0;
      for (int k = 0; k < ACQ_BINS; k++) bin_sum += longint'(cell_at(group, o, k));
      if (!path_run) begin
        for (int k = 1; k < ACQ_BINS; k++) begin
          if (cell_at(group, o, k) > best) begin
            best = cell_at(group, o, k);
            bin  = k;
          end
        end
      end
      for (int i = 0; i < NUM_PEAKS; i++) begin
        if (list[i].valid && best == int'(list[i].energy) && run_last[i] == o - 1) extend = i;
        if (list[i].valid && o - run_last[i] <= 2) near = i;
      end

      // Extend a run of equal cells and name the entry by the run's centre
      if (extend >= 0) begin
        run_last[extend] = o;
        list[extend].location.offset = OFFSET_W'(run_first[extend] + (o - run_first[extend]) / 2);
        continue;
      end
      if (near >= 0 && best <= int'(list[near].energy)) continue;
      if (near >= 0) begin
        for (int i = near; i < NUM_PEAKS - 1; i++) begin
          list[i] = list[i+1];
          run_first[i] = run_first[i+1];
          run_last[i] = run_last[i+1];
        end
        list[NUM_PEAKS-1] = '0;
      end
      for (int i = NUM_PEAKS - 1; i >= 0; i--) begin
        if (!list[i].valid || best > int'(list[i].energy)) place = i;
      end
      if (place == NUM_PEAKS) continue;
      for (int i = NUM_PEAKS - 1; i > place; i--) begin
        list[i] = list[i-1];
        run_first[i] = run_first[i-1];
        run_last[i] = run_last[i-1];
      end
      run_first[place] = o;
      run_last[place] = o;
      list[place].valid = 1'b1;
      list[place].energy = ACQ_CELL_W'(best);
      list[place].location.offset = OFFSET_W'(o);
      list[place].location.bin = BIN_W'(bin);
      // Neighbour bins of the best one, none in a path run
      list[place].energy_below = '0;
      list[place].energy_above = '0;
      if (!path_run) begin
        list[place].energy_below =
            ACQ_CELL_W'(cell_at(group, o, wrap(longint'(bin) - 1, ACQ_BINS)));
        list[place].energy_above =
            ACQ_CELL_W'(cell_at(group, o, wrap(longint'(bin) + 1, ACQ_BINS)));
      end
      // Flat when below 1.5 times the mean bin of its offset
      list[place].flat = 32 * longint'(best) < 3 * bin_sum;
    end
  endtask

  // Largest cell around a location, earlier offset then lower bin on a tie
  function automatic peak_t expected_capture(input int group, input cell_t location);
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
        if (!best.valid || cell_at(group, o, near_bins[b]) > int'(best.energy)) begin
          best.valid = 1'b1;
          best.energy = ACQ_CELL_W'(cell_at(group, o, near_bins[b]));
          best.location.offset = OFFSET_W'(o);
          best.location.bin = BIN_W'(near_bins[b]);
          best.energy_below =
              ACQ_CELL_W'(cell_at(group, o, wrap(longint'(near_bins[b]) - 1, ACQ_BINS)));
          best.energy_above =
              ACQ_CELL_W'(cell_at(group, o, wrap(longint'(near_bins[b]) + 1, ACQ_BINS)));
        end
      end
    end
    return best;
  endfunction

  // Largest cell of every bin within one offset of N/2 (all offsets with everywhere set), earlier
  // offset then lower bin on a tie
  function automatic peak_t expected_centre(input int group, input bit everywhere = 0);
    peak_t  best = '0;
    longint best_sum = 0;
    int     first = everywhere ? 0 : window / 2 - 1;
    int     last = everywhere ? window - 1 : window / 2 + 1;
    for (int o = first; o <= last; o++) begin
      longint sum = 0;
      for (int b = 0; b < ACQ_BINS; b++) sum += longint'(cell_at(group, o, b));
      for (int b = 0; b < ACQ_BINS; b++) begin
        if (!best.valid || cell_at(group, o, b) > int'(best.energy)) begin
          best.valid = 1'b1;
          best.energy = ACQ_CELL_W'(cell_at(group, o, b));
          best.location.offset = OFFSET_W'(o);
          best.location.bin = BIN_W'(b);
          best.energy_below = ACQ_CELL_W'(cell_at(group, o, wrap(longint'(b) - 1, ACQ_BINS)));
          best.energy_above = ACQ_CELL_W'(cell_at(group, o, wrap(longint'(b) + 1, ACQ_BINS)));
          best_sum = sum;
        end
      end
    end
    best.flat = best.valid && (32 * longint'(best.energy) < 3 * best_sum);
    return best;
  endfunction

  // Window moves from the slip integral, which restarts only with a run from idle
  int slip_fraction;

  function automatic int next_move();
    int sum = slip_fraction + int'($signed(cfg.acq_slip));
    slip_fraction = sum & 'sh00FF_FFFF;
    if (sum >= 'sh0100_0000) return 1;
    if (sum < 0) return -1;
    return 0;
  endfunction

  // Chips from one path reference to the next: an even multiple of sf of at least max(N/2, M/8)
  function automatic int anchor_step();
    int least = (window / 2 > length / 8) ? window / 2 : length / 8;
    int step = sf;
    if (slot_path()) return window / 2;
    while (step < least || step % 2 != 0) step += sf;
    return step;
  endfunction

  // Check the spacing and reference of every dwell against the rules of each run
  int dwells_checked = 0;

  task automatic check_dwells();
    for (int i = dwells_checked; i < dwell_start.size(); i++) begin
      automatic int r = dwell_run[i];
      automatic int how = run_how[r];
      automatic int step_chips = window / 2;
      automatic longint spacing = longint'(window);
      automatic int want_ref;
      automatic int move;
      if (dwell_number[i] == 0 && how == HOW_IDLE) begin
        slip_fraction = 'sh0080_0000;
        continue;
      end
      if (i == 0) continue;
      move = next_move();
      if (mode == "path") begin
        step_chips = anchor_step();
        spacing = 2 * longint'(step_chips);
      end else if (mode == "triggered") begin
        step_chips = 0;
      end else if (dwell_number[i] == 0) begin
        step_chips = (how == HOW_HOLD) ? 0 : (how == HOW_EXTRA) ? window : window / 2;
      end
      want_ref = wrap(longint'(dwell_ref[i-1]) + longint'(step_chips), period);
      check(dwell_start[i] - dwell_start[i-1] == spacing + longint'(move), $sformatf(
            "run %0d dwell %0d starts %0d after the dwell before, expected %0d",
            r,
            dwell_number[i],
            dwell_start[i] - dwell_start[i-1],
            spacing + longint'(move)
            ));
      check(dwell_ref[i] == want_ref, $sformatf(
            "run %0d dwell %0d ref %0d after %0d, expected %0d",
            r,
            dwell_number[i],
            dwell_ref[i],
            dwell_ref[i-1],
            want_ref
            ));
    end
    dwells_checked = dwell_start.size();
  endtask

  function automatic int last_dwell_of(input int r);
    int last = -1;
    foreach (dwell_run[i]) if (dwell_run[i] == r) last = i;
    return last;
  endfunction

  function automatic logic [NUM_PEAKS-1:0] flat_bits(input acq_result_t r);
    for (int i = 0; i < NUM_PEAKS; i++) flat_bits[i] = r.peak[i].valid && r.peak[i].flat;
  endfunction

  // Check one result against the final cells of its group and its run
  task automatic check_result(input int k, input cell_t [NUM_PEAKS-1:0] locations,
                              input logic [NUM_PEAKS-1:0] mask);
    automatic acq_result_t got = results[k];
    automatic int r = complete_runs[k];
    automatic int last = last_dwell_of(r);
    automatic bit verify_run = (run_mode[r] == ACQ_RUN_VERIFY);
    automatic bit path_run = (run_mode[r] == ACQ_RUN_PATH);
    automatic longint noise = 0;
    peak_t [NUM_PEAKS-1:0] list;

    check(!$isunknown(got), "X on the result");
    check(got.mode == run_mode[r], $sformatf(
          "result %0d mode %s, run %0d is %s", k, got.mode.name(), r, run_mode[r].name()));
    check(longint'(got.dwell_start) == dwell_start[last], $sformatf(
          "result %0d dwell_start %0d, last dwell at %0d", k, got.dwell_start, dwell_start[last]));
    check(int'(got.ref_phase) == dwell_ref[last], $sformatf(
          "result %0d ref_phase %0d, last dwell ref %0d", k, got.ref_phase, dwell_ref[last]));
    for (int o = 0; o < window; o++)
      for (int b = 0; b < ACQ_BINS; b++)
        noise += longint'(list_cell(k, o, b, path_run && slot_path()));
    check(longint'(got.noise_sum) == (noise & 64'hFFFF_FFFF), $sformatf(
          "result %0d noise %0d, cells sum to %0d", k, got.noise_sum, noise));
    expected_peaks(k, path_run, list);
    for (int i = 0; i < NUM_PEAKS; i++) begin
      if (verify_run) begin
        peak_t want = mask[i] ? expected_capture(k, locations[i]) : '0;
        check(got.peak[i] == want, $sformatf(
              "result %0d capture %0d: %p, expected %p", k, i, got.peak[i], want));
      end
      check(lists[k][i] == list[i], $sformatf(
            "result %0d peak %0d: %p, expected %p", k, i, lists[k][i], list[i]));
      if (!verify_run) check(got.peak[i] == lists[k][i], "result peaks differ from the list");
    end

    // Check the centre capture, kept by a whole run only
    begin
      peak_t want_centre = (path_run && whole != 0) ? expected_centre(k) : '0;
      check(got.centre == want_centre, $sformatf(
            "result %0d centre: %p, expected %p", k, got.centre, want_centre));
      if (want_centre.valid) begin
        $display("[%0d] result %0d: centre offset %0d bin %0d energy %0d, neighbours %0d %0d%s",
                 cycle, k, got.centre.location.offset, got.centre.location.bin, got.centre.energy,
                 got.centre.energy_below, got.centre.energy_above, got.centre.flat ? ", flat" : "");
      end
    end

    // Check the strongest capture of a whole run
    begin
      peak_t want_strongest = (path_run && whole != 0) ? expected_centre(k, 1) : '0;
      check(got.strongest == want_strongest, $sformatf(
            "result %0d strongest: %p, expected %p", k, got.strongest, want_strongest));
      if (want_strongest.valid) begin
        $display("[%0d] result %0d: strongest offset %0d bin %0d energy %0d, neighbours %0d %0d%s",
                 cycle, k, got.strongest.location.offset, got.strongest.location.bin,
                 got.strongest.energy, got.strongest.energy_below, got.strongest.energy_above,
                 got.strongest.flat ? ", flat" : "");
      end
    end

    // Lines for the checker
    $fdisplay(fd_rtl, "result %0d run %0d", k, r);
    for (int o = 0; o < window; o++) begin
      string line = $sformatf("cell %0d %0d", r, o);
      for (int b = 0; b < ACQ_BINS; b++) line = {line, $sformatf(" %0d", cell_at(k, o, b))};
      $fdisplay(fd_rtl, "%s", line);
    end
    for (int i = 0; i < NUM_PEAKS; i++) begin
      peak_t peak = lists[k][i];
      $fdisplay(fd_rtl, "peak %0d %0d %0d %0d %0d %0d", r, i, peak.valid, peak.energy,
                peak.location.offset, peak.location.bin);
      if (verify_run && mask[i]) begin
        $fdisplay(fd_rtl, "capture %0d %0d %0d %0d %0d %0d", r, i, got.peak[i].valid,
                  got.peak[i].energy, got.peak[i].location.offset, got.peak[i].location.bin);
      end
    end
    $fdisplay(fd_rtl, "noise %0d %0d", r, got.noise_sum);
    $display("[%0d] result %0d: run %0d %s, last dwell at %0d ref %0d, noise %0d, %0d flat", cycle,
             k, r, got.mode.name(), got.dwell_start, got.ref_phase, got.noise_sum,
             $countones(flat_bits(got)));
  endtask

  // Where the signal should be in a result, or -1 when its hypothesis is outside the window
  function automatic real signal_offset(input int k);
    real span = 2.0 * real'(period) / (1.0 + ppm * 1.0e-6);
    real want = expected_offset(longint'(results[k].dwell_start), int'(results[k].ref_phase));
    return (want > 1.5 && want < real'(window) - 2.5) ? want : -1.0;
  endfunction

  // Requantized sample without noise, as the filter sees it
  function automatic int clean_level(input longint n);
    real phase = chip_origin + real'(n) * (1.0 + ppm * 1.0e-6) / 2.0;
    int  raw = int'(amplitude * pulse_value(phase));
    int  level = int'($floor(real'(raw) / real'(1 << in_shift) + 0.5));
    return (level > 7) ? 7 : (level < -7) ? -7 : level;
  endfunction

  // Strongest cell of a noise-free, zero-Doppler result by the energy and peak list rules, and
  // the offset where the chip r[M-1] is centred. Bin 0 is exact, and the other bins are bounded
  // by the sum of the segment magnitudes, so the strongest cell is known without the FFT.
  task automatic check_placement(input int k, input real want);
    longint start = longint'(results[k].dwell_start);
    int ref_phase = int'(results[k].ref_phase);
    int half = (mag_shift > 0) ? (1 << (mag_shift - 1)) : 0;
    longint low[] = new[window];
    longint high[] = new[window];
    int pick = -1;
    int first = -1;
    int last = -1;
    int centre = int'(want);
    peak_t top = results[k].peak[0];
    longint cell_max = 65535;
    string note = "";

    check(dwells == 1 && ppm == 0.0 && doppler == 0.0 && noise_sigma == 0.0 && path_gain == 0.0,
          "exact placement needs one dwell, no noise, no rate or carrier offset and one path");

    // Bound every cell of the window
    for (int o = 0; o < window; o++) begin
      longint bin0 = 0;
      longint spread = 0;
      for (int s = 0; s < segments; s++) begin
        longint part = 0;
        for (int i = s * ACQ_SEGMENT_CHIPS; i < (s + 1) * ACQ_SEGMENT_CHIPS; i++) begin
          longint n = start + longint'(o) - 2 * longint'(length - 1 - i);
          part += longint'(chip_value(longint'(ref_phase + i)) * real'(clean_level(n)));
        end
        bin0 += part;
        spread += (part < 0) ? -part : part;
      end
      low[o]  = (bin0 * bin0 + half) >>> mag_shift;
      high[o] = ((spread + 4) * (spread + 4) + half) >>> mag_shift;
      if (low[o] > cell_max) low[o] = cell_max;
      if (high[o] > cell_max) high[o] = cell_max;
    end

    // Centre of the first run of saturated cells, or else the strongest cell
    for (int o = 0; o < window && first < 0; o++) if (low[o] == cell_max) first = o;
    if (first >= 0) begin
      last = first;
      while (last + 1 < window && low[last+1] == cell_max) last++;
      pick = first + (last - first) / 2;
    end else begin
      pick = 0;
      for (int o = 1; o < window; o++) if (low[o] > low[pick]) pick = o;
      first = pick;
      last  = pick;
    end
    for (int o = 0; o < window; o++) begin
      if (o >= first && o <= last) continue;
      check((o < pick) ? (high[o] < low[pick]) : (high[o] <= low[pick]), $sformatf(
            "result %0d: offset %0d may reach %0d against %0d at offset %0d, no exact placement",
            k,
            o,
            high[o],
            low[pick],
            pick
            ));
    end

    // Strongest cell and hand-off sample against the rules
    if (low[pick] == cell_max) note = " saturated";
    check(top.valid && int'(top.location.offset) == pick && top.location.bin == '0, $sformatf(
          "result %0d: strongest cell at offset %0d bin %0d, the rules give offset %0d bin 0",
          k,
          top.location.offset,
          top.location.bin,
          pick
          ));
    check(real'(centre) == want, $sformatf(
          "result %0d: chip centre %0.2f is not on a sample", k, want));
    check(pick == centre, $sformatf(
          "result %0d: hand-off sample %0d, the chip of phase %0d is centred on %0d",
          k,
          start + longint'(pick),
          (ref_phase + length - 1) % period,
          start + longint'(centre)
          ));
    $display(
        "[%0d] result %0d: hand-off sample %0d phase %0d, chip centred on %0d (%0d), cell %0d%s",
        cycle, k, start + longint'(pick), (ref_phase + length - 1) % period,
        start + longint'(centre), pick - centre, low[pick], note);
  endtask

  // Signal found where the code timing puts it
  task automatic check_signal(input int k, input peak_t peak, input real want);
    int  bin = int'(peak.location.bin);
    int  bin_offset = (bin >= ACQ_BINS / 2) ? bin - ACQ_BINS : bin;
    // Accept the main lobe, which widens as fewer segments are used
    real bin_reach = (segments >= 16) ? 0.5 : 8.0 / real'(segments);
    real miss = real'(peak.location.offset) - want;
    check(peak.valid && miss > -1.5 && miss < 1.5, $sformatf(
          "result %0d: strongest cell at offset %0d, signal at %0.2f", k, peak.location.offset, want
          ));
    if (mode != "path") begin
      check(
          (real'(bin_offset) - doppler <= bin_reach) && (doppler - real'(bin_offset) <= bin_reach),
          $sformatf("strongest cell in bin %0d, carrier at %0.1f bins", bin, doppler));
    end
    $display("[%0d] result %0d: signal at offset %0d bin %0d energy %0d (expected %0.2f)", cycle,
             k, peak.location.offset, bin, peak.energy, want);
  endtask

  // Second path found in the peak list
  task automatic check_echo(input int k, input real want);
    automatic bit found = 1'b0;
    for (int i = 0; i < NUM_PEAKS; i++) begin
      automatic real miss = real'(results[k].peak[i].location.offset) - want;
      if (results[k].peak[i].valid && miss > -1.5 && miss < 1.5) found = 1'b1;
    end
    check(found, $sformatf("result %0d: second path at offset %0.2f not in the peak list", k, want
          ));
    $display("[%0d] result %0d: second path expected at %0.2f, %s", cycle, k, want,
             found ? "found" : "missing");
  endtask

  // Issue a command from idle
  task automatic issue(input acq_cmd_t command, output longint accept_index);
    cmd <= command;
    cmd_valid <= 1'b1;
    next_mode   = command.mode;
    next_dwells = int'(command.dwells);
    next_stream = command.stream;
    do @(posedge clk); while (!cmd_ready);
    accept_index = longint'(index);
    idle_start   = 1'b1;
    cmd_valid <= 1'b0;
    $display("[%0d] %s command accepted at index %0d%s", cycle, command.mode.name(), accept_index,
             command.stream ? ", streaming" : "");
  endtask

  // Queue a command behind the open run
  task automatic enqueue(input acq_cmd_t command, input int how, input bit at_next_dwell);
    cmd <= command;
    cmd_valid <= 1'b1;
    do @(posedge clk); while (!cmd_ready);
    check(u_dut.u_seq.state_r != 3'd0, "queued command taken while idle");
    queued = 1'b1;
    queued_now = at_next_dwell;
    queued_how = how;
    queued_mode = command.mode;
    queued_dwells = int'(command.dwells);
    cmd_valid <= 1'b0;
    $display("[%0d] %s command queued at index %0d", cycle, command.mode.name(), index);
  endtask

  // Wait for the next result
  task automatic wait_result(input int k);
    while (results_seen <= k) begin
      @(posedge clk);
    end
  endtask

  function automatic acq_cmd_t base_command(input acq_run_e command_mode, input int run_dwells);
    acq_cmd_t c = '0;
    c.mode   = command_mode;
    c.dwells = ACQ_DWELLS_W'(run_dwells);
    return c;
  endfunction

  task automatic write_verify(input int r, input cell_t [NUM_PEAKS-1:0] locations,
                              input logic [NUM_PEAKS-1:0] mask);
    for (int i = 0; i < NUM_PEAKS; i++) begin
      if (mask[i]) begin
        $fdisplay(fd_stim, "verify %0d %0d %0d %0d", r, i, locations[i].offset, locations[i].bin);
      end
    end
  endtask

  // Runs from idle, each after the result of the one before
  task automatic scenario_runs();
    longint accept_index;
    longint previous_start;
    int previous_ref;
    automatic cell_t [NUM_PEAKS-1:0] locations = '0;
    automatic logic [NUM_PEAKS-1:0] mask = '0;
    int k = 0;

    for (int r = 0; r < runs; r++) begin
      automatic bit last = (r == runs - 1);
      automatic bit verify_run = last && (verify != 0);
      automatic bit round = (r > 0) && (new_round != 0);
      automatic bit aborted = (r == 0) && (abort_first != 0);
      automatic
      acq_run_e
      command_mode = (mode == "path") ? ACQ_RUN_PATH : verify_run ? ACQ_RUN_VERIFY : ACQ_RUN_SEARCH;
      automatic bit reuse = (r > 0) && !(r == 1 && abort_first != 0) && (mode != "path");
      automatic int start_latency = reuse ? START_SHORT : START_LONG;
      automatic acq_cmd_t command = base_command(command_mode, dwells);
      automatic int run_id = run_mode.size();

      command.new_round = round;
      command.whole = (mode == "path") && (whole != 0);
      if (verify_run) begin
        // Keep each candidate on its hypothesis across the gap between the runs
        automatic
        longint
        gap = longint'(index) + longint'(START_SHORT) - previous_start - longint'(window);
        for (int i = 0; i < NUM_PEAKS; i++) begin
          automatic longint o = longint'(results[k-1].peak[i].location.offset) - gap;
          mask[i] = results[k-1].peak[i].valid && o >= 0 && o < longint'(window);
          locations[i].offset = OFFSET_W'(o);
          locations[i].bin = results[k-1].peak[i].location.bin;
        end
        command.verify_mask = mask;
        command.verify_location = locations;
        write_verify(run_id, locations, mask);
      end
      if (timed != 0) begin
        command.timed = 1'b1;
        command.start_index = INDEX_W'(cmd_index + START_LONG + timed_extra);
      end
      issue(command, accept_index);

      if (aborted) begin
        repeat (START_LONG + window * 2) @(posedge clk);
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
        repeat (40) begin
          @(posedge clk);
          check(!result.done, "done after an abort");
        end
        step_index.delete();
        $display("[%0d] run %0d aborted after %0d dwells", cycle, run_id, run_seen[run_id]);
        continue;
      end

      wait_result(k);
      check_dwells();
      begin
        automatic int first = -1;
        foreach (dwell_run[i]) if (dwell_run[i] == run_id && first < 0) first = i;
        if (timed != 0) begin
          check(dwell_start[first] == longint'(command.start_index), $sformatf(
                "first dwell at %0d, start_index %0d", dwell_start[first], command.start_index));
        end else begin
          check(dwell_start[first] == accept_index + longint'(start_latency), $sformatf(
                "first dwell at %0d, expected %0d",
                dwell_start[first],
                accept_index + longint'(start_latency)
                ));
        end
        if (mode == "triggered") check(dwell_ref[first] == 0, "triggered reference not at 0");
        if (reuse && mode == "periodic") begin
          automatic int want = (previous_ref + (round ? 0 : window / 2)) % period;
          check(dwell_ref[first] == want, $sformatf(
                "run %0d starts at ref %0d, expected %0d", run_id, dwell_ref[first], want));
        end else if (reuse) begin
          check(dwell_ref[first] == previous_ref, "held reference changed");
        end
      end
      check_result(k, locations, mask);
      previous_start = dwell_start[$];
      previous_ref   = dwell_ref[$];
      if (last && amplitude > 0.0 && !(verify_run && !mask[0])) begin
        automatic
        real
        want = expected_offset(
            longint'(results[k].dwell_start), int'(results[k].ref_phase)
        );
        check_signal(k, results[k].peak[0], want);
        if (path_gain != 0.0) check_echo(k, want + 2.0 * real'(path_delay));
      end
      k++;
    end
  endtask

  // One streaming search, rounds back to back, then a verify queued behind it or an abort
  task automatic scenario_stream();
    longint accept_index;
    automatic acq_cmd_t command = base_command(ACQ_RUN_SEARCH, dwells);
    automatic int found = -1;
    automatic cell_t [NUM_PEAKS-1:0] locations = '0;
    automatic logic [NUM_PEAKS-1:0] mask = '0;

    command.stream = 1'b1;
    issue(command, accept_index);
    for (int k = 0; k < rounds; k++) begin
      automatic real want;
      wait_result(k);
      check_dwells();
      check_result(k, '0, '0);
      want = signal_offset(k);
      if (want >= 0.0) begin
        check_signal(k, results[k].peak[0], want);
        if (exact != 0) check_placement(k, want);
        if (found < 0) found = k;
      end
      if (verify != 0 && found == k) begin
        // Verify the candidates of this round while the next one runs, offsets unchanged
        automatic acq_cmd_t queued_command = base_command(ACQ_RUN_VERIFY, verify_dwells);
        for (int i = 0; i < NUM_PEAKS; i++) begin
          mask[i] = results[k].peak[i].valid;
          locations[i] = results[k].peak[i].location;
        end
        queued_command.verify_mask = mask;
        queued_command.verify_location = locations;
        write_verify(run_mode.size(), locations, mask);
        // Present the verify as late in the dwell as the test asks
        if (queue_at_offset > 0) begin
          while (int'(u_dut.u_seq.offset_r) < queue_at_offset) @(posedge clk);
          $display("[%0d] verify presented at offset %0d", cycle, u_dut.u_seq.offset_r);
        end
        enqueue(queued_command, HOW_EXTRA, 1'b1);
        begin
          automatic int v = k + 1;
          // The round that was running may still end at the takeover and give its result
          wait_result(v);
          if (results[v].mode == ACQ_RUN_SEARCH) begin
            check_dwells();
            check_result(v, '0, '0);
            v++;
            wait_result(v);
          end
          check_dwells();
          check_result(v, locations, mask);
          check_signal(v, results[v].peak[0], real'(results[k].peak[0].location.offset));
          check(u_dut.u_seq.state_r == 3'd0 || u_dut.u_seq.state_r == 3'd4,
                "engine still runs after verify");
        end
        return;
      end
    end
    check(found >= 0 || amplitude == 0.0, "no round found the signal");
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    repeat (40) begin
      @(posedge clk);
      check(!result.done, "done after an abort");
    end
    step_index.delete();
  endtask

  // Search rounds as separate commands, each queued while the round before runs
  task automatic scenario_queue();
    longint accept_index;
    automatic acq_cmd_t command = base_command(ACQ_RUN_SEARCH, dwells);
    automatic int found = -1;

    issue(command, accept_index);
    for (int k = 0; k < rounds; k++) begin
      automatic real want;
      if (k < rounds - 1) begin
        automatic acq_cmd_t next_command = base_command(ACQ_RUN_SEARCH, dwells);
        next_command.new_round = 1'b1;
        enqueue(next_command, HOW_HOLD, 1'b0);
      end
      wait_result(k);
      check_dwells();
      check_result(k, '0, '0);
      want = signal_offset(k);
      if (want >= 0.0) begin
        check_signal(k, results[k].peak[0], want);
        if (found < 0) found = k;
      end
    end
    check(found >= 0 || amplitude == 0.0, "no round found the signal");
    repeat (40) @(posedge clk);
    check(u_dut.u_seq.state_r == 3'd0, "engine not idle after the last queued round");
  endtask

  // A search, an abort that drops the held reference, and a verify that reloads it at the
  // start where every candidate keeps its offset
  task automatic scenario_reload();
    longint accept_index;
    automatic acq_cmd_t command = base_command(ACQ_RUN_SEARCH, dwells);
    automatic acq_cmd_t verify_command = base_command(ACQ_RUN_VERIFY, verify_dwells);
    automatic cell_t [NUM_PEAKS-1:0] locations = '0;
    automatic logic [NUM_PEAKS-1:0] mask = '0;
    longint start;
    int lead;

    issue(command, accept_index);
    wait_result(0);
    check_dwells();
    check_result(0, '0, '0);
    check_signal(0, results[0].peak[0], expected_offset(
                 longint'(results[0].dwell_start), int'(results[0].ref_phase)));
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    @(posedge clk);

    // Place the verify from where the generator stands
    lead  = wrap(generator_count - longint'(results[0].ref_phase), period);
    start = longint'(results[0].dwell_start) + 2 * longint'(lead);
    $display("[%0d] reload: generator %0d chips past the last reference, verify at %0d", cycle,
             lead, start);
    check(start >= longint'(index) + START_LONG + 8, "verify start too close for a reload");
    for (int i = 0; i < NUM_PEAKS; i++) begin
      mask[i] = results[0].peak[i].valid;
      locations[i] = results[0].peak[i].location;
    end
    verify_command.verify_mask = mask;
    verify_command.verify_location = locations;
    verify_command.timed = 1'b1;
    verify_command.start_index = INDEX_W'(start);
    write_verify(1, locations, mask);
    issue(verify_command, accept_index);
    wait_result(1);
    check_dwells();
    check(dwell_start[dwell_start.size()-verify_dwells] == start, "verify not at start_index");
    check(dwell_ref[dwell_ref.size()-verify_dwells] == wrap(
          longint'(results[0].ref_phase) + longint'(lead), period),
          "reloaded reference is not where the generator stood");
    check_result(1, locations, mask);
    check_signal(1, results[1].peak[0], real'(results[0].peak[0].location.offset));
  endtask

  // Open both files and write the header of the stimulus
  task automatic open_files();
    automatic string line = "code ";
    fd_stim = $fopen({dir, "/acq_stim.txt"}, "w");
    fd_rtl  = $fopen({dir, "/acq_rtl.txt"}, "w");
    if (fd_stim == 0 || fd_rtl == 0) begin
      $display("TEST FAILED: cannot open output files in %s", dir);
      $finish;
    end
    foreach (code[i]) line = {line, code[i] ? "1" : "0"};
    $fwrite(fd_stim, "cfg segments %0d window %0d in_shift %0d mag_shift %0d", segments, window,
            in_shift, mag_shift);
    $fwrite(fd_stim, " mode %s period %0d dwells %0d slip %0d sf %0d whole %0d\n", mode, period,
            dwells, cfg.acq_slip, sf, whole);
    $fdisplay(fd_stim, "%s", line);
  endtask

  // A search presented in the first cycle after a reset. Before the reset the delay line fills
  // with the signal, after it only noise arrives and the samples are numbered from 0 again, as
  // the block numbers them. The files restart at the reset, so the checker knows no sample from
  // before it and cannot model a cell that uses one.
  task automatic scenario_reset();
    longint accept_index;
    automatic acq_cmd_t command = base_command(ACQ_RUN_SEARCH, dwells);
    automatic longint fill_wait = 2 * longint'(length) - longint'(START_LONG);
    longint oldest;
    longint mean_cell;

    rst_n <= 1'b0;
    @(posedge clk);
    amplitude = 0.0;
    repeat (3) @(posedge clk);
    $fclose(fd_stim);
    $fclose(fd_rtl);
    open_files();
    sample_count = 0;
    filter_shift = -1;
    $display("[%0d] reset after %0d samples of signal, noise only from now on", cycle, air_count);
    rst_n <= 1'b1;

    issue(command, accept_index);
    if (fill_wait < 0) fill_wait = 0;
    check(accept_index <= fill_wait + 4, $sformatf(
          "command accepted at index %0d, the delay line is fresh enough from %0d",
          accept_index,
          fill_wait
          ));

    wait_result(0);
    check_dwells();
    check(dwell_start[0] == accept_index + longint'(START_LONG), $sformatf(
          "first dwell at %0d, expected %0d", dwell_start[0], accept_index + longint'(START_LONG)));
    check_result(0, '0, '0);

    // Oldest tap of the first evaluation, and the strongest cell against the mean of the noise,
    // which a noise cell passes 20 times with probability e^-20
    oldest = dwell_start[0] - 2 * longint'(length - 1);
    check(oldest >= 0, $sformatf(
          "first dwell at %0d reaches sample %0d, before the reset", dwell_start[0], oldest));
    mean_cell = longint'(results[0].noise_sum) / longint'(window * ACQ_BINS);
    check(mean_cell > 0 && longint'(results[0].peak[0].energy) < 20 * mean_cell, $sformatf(
          "strongest cell %0d at offset %0d bin %0d, the mean cell of noise is %0d",
          results[0].peak[0].energy,
          results[0].peak[0].location.offset,
          results[0].peak[0].location.bin,
          mean_cell
          ));
    $display("[%0d] first dwell at %0d, oldest tap %0d, strongest cell %0d, mean cell %0d", cycle,
             dwell_start[0], oldest, results[0].peak[0].energy, mean_cell);
  endtask

  initial begin
    automatic int unsigned seed = 1;
    int start_latency;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("segments=%d", segments));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("dwells=%d", dwells));
    void'($value$plusargs("in_shift=%d", in_shift));
    void'($value$plusargs("mag_shift=%d", mag_shift));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("runs=%d", runs));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("target_round=%d", target_round));
    void'($value$plusargs("new_round=%d", new_round));
    void'($value$plusargs("verify=%d", verify));
    void'($value$plusargs("verify_dwells=%d", verify_dwells));
    void'($value$plusargs("queue_at_offset=%d", queue_at_offset));
    void'($value$plusargs("abort_first=%d", abort_first));
    void'($value$plusargs("ref_latency=%d", ref_latency));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("cmd_index=%d", cmd_index));
    void'($value$plusargs("target_offset=%d", target_offset));
    void'($value$plusargs("sf=%d", sf));
    void'($value$plusargs("data=%d", data));
    void'($value$plusargs("path_delay=%d", path_delay));
    void'($value$plusargs("path_gain=%f", path_gain));
    void'($value$plusargs("timed=%d", timed));
    void'($value$plusargs("timed_extra=%d", timed_extra));
    void'($value$plusargs("whole=%d", whole));
    void'($value$plusargs("generator_start=%d", generator_start));
    void'($value$plusargs("frame_move=%d", frame_move));
    void'($value$plusargs("frame_move_dwell=%d", frame_move_dwell));
    void'($value$plusargs("cycles=%d", cycle_limit));
    void'($value$plusargs("ppm=%f", ppm));
    void'($value$plusargs("doppler=%f", doppler));
    void'($value$plusargs("amplitude=%f", amplitude));
    void'($value$plusargs("noise=%f", noise_sigma));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("pulse=%s", pulse));
    void'($value$plusargs("sample_every=%d", sample_every));
    void'($value$plusargs("exact=%d", exact));
    void'($value$plusargs("dir=%s", dir));
    length = segments * ACQ_SEGMENT_CHIPS;
    $display("tb_acq: seed %0d, %s, M %0d N %0d K %0d P %0d mode %s, %0.0f ppm, gaps %0d%%", seed,
             scenario, length, window, dwells, period, mode, ppm, gap_pct);

    // Code, configuration and stimulus header
    code = new[period];
    foreach (code[i]) code[i] = 1'($urandom_range(1));
    generator_count = (mode == "triggered") ? 0 : generator_start;
    if (mode == "path") generator_count = longint'(sf) * ((generator_start + sf - 1) / sf);
    cfg.triggered = (mode == "triggered");
    cfg.sf = SF_W'(sf);
    cfg.code_period = CODE_PHASE_W'(period);
    cfg.acq_segments = 5'(segments);
    cfg.acq_window = 12'(window);
    cfg.acq_in_shift = 4'(in_shift);
    cfg.acq_mag_shift = 5'(mag_shift);
    cfg.acq_slip = $rtoi(-ppm * 1.0e-6 * real'(window) * 16777216.0);

    // Place the signal at the target offset of the first dwell, target_round rounds later
    // in a stream, where every round moves the hypotheses back by N offsets
    start_latency = (timed != 0) ? START_LONG + timed_extra : START_LONG;
    chip_origin = real'(generator_count + longint'(length) - 1) + chip_shift() -
        real'(cmd_index + start_latency + target_offset + target_round * window) *
        (1.0 + ppm * 1.0e-6) / 2.0;

    open_files();

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    wait (sample_count >= longint'(cmd_index));

    case (scenario)
      "runs":   scenario_runs();
      "stream": scenario_stream();
      "reload": scenario_reload();
      "queue":  scenario_queue();
      "reset":  scenario_reset();
      default: begin
        $display("TEST FAILED: unknown scenario %s", scenario);
        $finish;
      end
    endcase
    check(step_index.size() == 0, "steps without an FFT output");

    $fclose(fd_stim);
    $fclose(fd_rtl);
    $display("tb_acq: %0d fft lines, %0d dwells, %0d results, %0d samples, %0d cycles", fft_lines,
             dwell_start.size(), results.size(), sample_count, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
