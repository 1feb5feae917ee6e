// Output unit testbench

module tb_out;
  import snf_pkg::*;

  localparam int MAX_REPORTS = 20;
  localparam int DATA_ROOM = FIFO_DEPTH - REPORT_WORDS;
  localparam int DOC_LATENCY = 4;

  typedef struct packed {
    logic [AXIS_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              user;
  } word_t;

  typedef enum int {
    END_COMPLETE,
    END_TRUNCATED,
    END_UW_MISS
  } end_e;

  typedef enum int {
    SEQ_RESERVED,
    SEQ_LOST,
    SEQ_REPORTED,
    SEQ_SUMMARISED
  } seq_state_e;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  // Device under test
  burst_open_t               open_in;
  soft_symbol_t              soft_in;
  report_word_t              report_in;
  out_status_t               status;
  out_event_t                out_event;
  logic         [AXIS_W-1:0] tdata;
  logic         [KEEP_W-1:0] tkeep;
  logic                      tlast;
  logic                      tuser;
  logic                      tvalid;
  logic                      tready;

  snf_out u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_open  (open_in),
      .i_soft  (soft_in),
      .i_report(report_in),
      .o_status(status),
      .o_event (out_event),
      .o_tdata (tdata),
      .o_tkeep (tkeep),
      .o_tlast (tlast),
      .o_tuser (tuser),
      .o_tvalid(tvalid),
      .i_tready(tready)
  );

  // Bookkeeping
  string       test_name;
  int          seed;
  longint      cycle;
  longint      watchdog_limit;
  int unsigned checks;
  int unsigned errors;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  // Sink
  int ready_percent;
  bit sink_hold;
  int sink_credit;

  // A held sink still takes words while it has credit
  always @(negedge clk) begin
    if (sink_credit > 0) tready <= 1'b1;
    else tready <= !sink_hold && ($urandom_range(99) < ready_percent);
  end

  // Reference model of the FIFO rules
  int                 m_used;
  bit                 m_active;
  bit                 m_data_done;
  bit                 m_drop;
  int                 m_pos;
  logic        [63:0] m_word;
  int                 m_delivered;
  int                 m_report_count;
  int unsigned        m_lost_count;
  int unsigned        m_lost_seq;
  out_event_t         m_event;
  word_t              expected               [$];

  // Totals
  int                 total_symbols;
  int                 total_dropped;
  int                 total_overflows;
  int                 total_lost;
  int                 total_summaries;
  int                 most_summaries_waiting;
  int                 summaries_seen;
  int                 dut_symbols;
  int                 dut_dropped;
  int                 dut_overflows;
  int                 dut_lost;

  // Burst records, by sequence number
  seq_state_e         seq_state              [int unsigned];
  int                 seq_sent               [int unsigned];
  bit                 seq_pair               [int unsigned];
  int unsigned        next_seq;

  function automatic logic [7:0] soft_byte(logic signed [SOFT_W-1:0] value);
    return 8'(value);
  endfunction

  function automatic logic [KEEP_W-1:0] fill_keep(int fill);
    return KEEP_W'((1 << fill) - 1);
  endfunction

  function automatic void expect_word(logic [63:0] data, logic [KEEP_W-1:0] keep, bit last,
                                      bit user);
    word_t w;
    w.data = data;
    w.keep = keep;
    w.last = last;
    w.user = user;
    expected.push_back(w);
  endfunction

  function automatic void model_reset();
    m_used = 0;
    m_active = 0;
    m_data_done = 0;
    m_drop = 0;
    m_pos = 0;
    m_word = '0;
    m_delivered = 0;
    m_report_count = 0;
    m_lost_count = 0;
    m_lost_seq = 0;
    m_event = '0;
    expected.delete();
  endfunction

  // Advance the model by one cycle of inputs
  function automatic void model_step(bit pop);
    bit         pending;
    bit         room_one;
    bit         room_two;
    bit         summary_now;
    bit         reserve;
    int         add;
    int         step;
    out_event_t ev;

    ev = '0;
    add = 0;
    pending = (m_lost_count != 0);
    room_one = (m_used + REPORT_WORDS <= FIFO_DEPTH);
    room_two = (m_used + 2 * REPORT_WORDS <= FIFO_DEPTH);

    // Summary first, whenever no reserved burst is running
    summary_now = pending && room_one && !m_active;
    if (summary_now) begin
      expect_word({16'h0, TRUNC_LOST, STATUS_LOST, m_lost_seq}, '1, 0, 1);
      expect_word({32'h0, m_lost_count}, '1, 0, 1);
      expect_word('0, '1, 0, 1);
      expect_word('0, '1, 0, 1);
      expect_word('0, '1, 1, 1);
      add += REPORT_WORDS;
      m_lost_count = 0;
      total_summaries++;
      if (total_summaries - summaries_seen > most_summaries_waiting)
        most_summaries_waiting = total_summaries - summaries_seen;
    end

    if (open_in.valid) begin
      reserve = pending ? (summary_now && room_two) : room_one;
      m_active = reserve;
      m_data_done = 0;
      m_drop = 0;
      m_pos = 0;
      m_delivered = 0;
      m_report_count = 0;
      if (reserve) begin
        add += REPORT_WORDS;
        seq_state[open_in.seq] = SEQ_RESERVED;
      end else begin
        seq_state[open_in.seq] = SEQ_LOST;
        ev.lost_burst = 1;
        total_lost++;
        if (m_lost_count == 0) m_lost_seq = open_in.seq;
        m_lost_count++;
      end
    end

    if (soft_in.valid && m_active && !m_data_done) begin
      step = soft_in.pair ? 2 : 1;
      if (m_pos == 0) begin
        if (m_drop) begin
          ev.dropped_word = 1;
        end else if (m_used == FIFO_DEPTH) begin
          m_drop = 1;
          ev.dropped_word = 1;
          ev.overflow = 1;
        end else begin
          add += 1;
          m_word = '0;
        end
      end
      if (!m_drop) begin
        m_word[8*m_pos+:8] = soft_byte(soft_in.soft0);
        if (soft_in.pair) m_word[8*(m_pos+1)+:8] = soft_byte(soft_in.soft1);
        m_delivered++;
        ev.symbol = 1;
      end
      m_pos += step;
      if (m_pos == KEEP_W || soft_in.last) begin
        if (!m_drop) expect_word(m_word, fill_keep(m_pos), 0, 0);
        m_pos = 0;
      end
      if (soft_in.last) m_data_done = 1;
    end

    if (report_in.valid && m_active) begin
      if (!m_data_done) begin
        if (m_pos != 0 && !m_drop) expect_word(m_word, fill_keep(m_pos), 0, 0);
        m_pos = 0;
        m_data_done = 1;
      end
      expect_word(report_in.data, '1, report_in.last, 1);
      m_report_count++;
      if (report_in.last) m_active = 0;
    end

    if (ev.symbol) total_symbols++;
    if (ev.dropped_word) total_dropped++;
    if (ev.overflow) total_overflows++;
    m_used += add - int'(pop);
    m_event = ev;
  endfunction

  // Stream checker
  bit                 prev_stall;
  word_t              prev_word;
  int                 frame_values;
  int                 frame_report;
  bit                 frame_summary;
  int unsigned        frame_seq;
  int unsigned        frame_first;
  int                 pops;
  int                 keep_seen;
  int unsigned        last_summary_first;
  int unsigned        last_summary_count;
  logic        [63:0] summary_log        [$];

  function automatic void account_word(word_t w);
    int unsigned seq;
    int unsigned count;
    int          delivered;
    int          values_per_symbol;

    if (!w.user) begin
      check(frame_report == 0, "data word after a report_in word in one frame");
      for (int k = 0; k < KEEP_W; k++) frame_values += int'(w.keep[k]);
      if (w.keep != '1) keep_seen |= 1 << $countones(w.keep);
      else keep_seen |= 1 << KEEP_W;
      for (int k = 0; k < KEEP_W; k++) begin
        if (!w.keep[k]) check(w.data[8*k+:8] == 8'h0, "unused byte of the last data word not 0");
        else
          check(w.data[8*k+:8] == {{2{w.data[8*k+5]}}, w.data[8*k+:6]},
                "data byte not a sign-extended 6-bit value");
      end
      return;
    end

    check(w.keep == '1, "report_in word with TKEEP not 0xFF");
    unique case (frame_report)
      0: begin
        seq = w.data[31:0];
        frame_summary = (w.data[39:32] == STATUS_LOST);
        if (frame_summary) begin
          check(w.data[47:40] == TRUNC_LOST, "summary without truncation code 4");
          check(w.data[63:48] == '0, "summary word 0 has bits above 47");
          check(frame_values == 0, "summary with data words");
          frame_first = seq;
        end else begin
          frame_seq = seq;
          if (!seq_state.exists(seq))
            fail($sformatf("report_in of sequence %0d never opened", seq));
          else begin
            check(seq_state[seq] == SEQ_RESERVED, $sformatf(
                  "report_in of sequence %0d in state %s", seq, seq_state[seq].name()));
            seq_state[seq] = SEQ_REPORTED;
          end
        end
      end
      1: begin
        count = w.data[31:0];
        if (frame_summary) begin
          check(w.data[63:32] == '0, "summary word 1 has bits above 31");
          check(count > 0, "summary of zero lost bursts");
          for (int unsigned s = frame_first; s < frame_first + count; s++) begin
            if (!seq_state.exists(s)) fail($sformatf("summary names sequence %0d never opened", s));
            else begin
              check(seq_state[s] == SEQ_LOST, $sformatf(
                    "summary names sequence %0d in state %s", s, seq_state[s].name()));
              seq_state[s] = SEQ_SUMMARISED;
            end
          end
          summaries_seen++;
          last_summary_first = frame_first;
          last_summary_count = count;
          summary_log.push_back({frame_first, count});
        end else if (seq_pair.exists(frame_seq)) begin
          delivered = int'(count);
          values_per_symbol = seq_pair[frame_seq] ? 2 : 1;
          check(frame_values == delivered * values_per_symbol, $sformatf(
                "sequence %0d reports %0d symbols, stream carried %0d values",
                frame_seq,
                delivered,
                frame_values
                ));
          check(delivered <= seq_sent[frame_seq], "more symbols delivered than sent");
        end
      end
      default: begin
        if (frame_summary) check(w.data == '0, "summary word 2 to 4 not zero");
      end
    endcase
    check(w.last == (frame_report == REPORT_WORDS - 1), "TLAST not on the last report_in word");
    frame_report++;
    if (w.last) begin
      frame_report = 0;
      frame_values = 0;
    end
  endfunction

  function automatic void monitor_stream();
    word_t now;
    word_t want;

    now.data = tdata;
    now.keep = tkeep;
    now.last = tlast;
    now.user = tuser;
    if (prev_stall) begin
      check(tvalid === 1'b1, "TVALID dropped before the sink took the word");
      check(now === prev_word, "stream word changed under backpressure");
    end
    check(!$isunknown(tvalid), "X on TVALID");
    if (tvalid) check(!$isunknown(now), "X on the stream word");

    if (tvalid && tready) begin
      pops++;
      if (sink_credit > 0) sink_credit--;
      if (expected.size() == 0) begin
        fail($sformatf(
             "unexpected word %h keep %h last %0b user %0b", now.data, now.keep, now.last, now.user
             ));
      end else begin
        want = expected.pop_front();
        check(now === want, $sformatf(
              "stream word %h keep %h last %0b user %0b, expected %h keep %h last %0b user %0b",
              now.data,
              now.keep,
              now.last,
              now.user,
              want.data,
              want.keep,
              want.last,
              want.user
              ));
        account_word(now);
      end
    end
    prev_stall = tvalid && !tready;
    prev_word  = now;
  endfunction

  // Per-cycle checks and model update
  int reset_edges;

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog, %0d cycles", cycle);
      $finish;
    end
    if (!rst_n) begin
      if (reset_edges > 0) begin
        check(!tvalid && !tlast && !tuser && tdata == '0 && tkeep == '0,
              "stream outputs not 0 in reset");
        check(status == '0 && out_event == '0, "status or events not 0 in reset");
      end
      reset_edges++;
      prev_stall   = 0;
      frame_values = 0;
      frame_report = 0;
      model_reset();
    end else begin
      reset_edges = 0;
      check(status.reserved == m_active, $sformatf(
            "o_status.reserved %0b, expected %0b", status.reserved, m_active));
      check(status.overflow == m_drop, $sformatf(
            "o_status.overflow %0b, expected %0b", status.overflow, m_drop));
      check(int'(status.delivered) == m_delivered, $sformatf(
            "o_status.delivered %0d, expected %0d", status.delivered, m_delivered));
      check(out_event == m_event, $sformatf("o_event %b, expected %b", out_event, m_event));
      dut_symbols += int'(out_event.symbol);
      dut_dropped += int'(out_event.dropped_word);
      dut_overflows += int'(out_event.overflow);
      dut_lost += int'(out_event.lost_burst);
      monitor_stream();
      model_step(tvalid && tready);
    end
  end

  // Driver
  task automatic next();
    @(negedge clk);
    open_in   = '0;
    soft_in   = '0;
    report_in = '0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) next();
  endtask

  function automatic logic signed [SOFT_W-1:0] random_soft();
    int value;
    value = $urandom_range(62);
    return SOFT_W'(value - 31);
  endfunction

  // One burst as the burst framing would send it; stop_after < 0 runs it to the end
  task automatic send_burst(int symbols, bit pair, end_e kind, int gap_percent,
                            int stop_after = -1);
    int unsigned              seq;
    logic        [AXIS_W-1:0] word;

    seq = next_seq++;
    seq_sent[seq] = symbols;
    seq_pair[seq] = pair;
    open_in.valid = 1'b1;
    open_in.seq = seq;
    next();
    if (gap_percent > 0) idle($urandom_range(3));

    for (int i = 0; i < symbols; i++) begin
      if (i == stop_after) return;
      while (gap_percent > 0 && $urandom_range(99) < gap_percent) next();
      soft_in.valid = 1'b1;
      soft_in.pair  = pair;
      soft_in.soft0 = random_soft();
      soft_in.soft1 = random_soft();
      soft_in.last  = (i == symbols - 1) && (kind == END_COMPLETE);
      next();
    end
    if (stop_after >= 0) return;
    if (gap_percent > 0) idle($urandom_range(4));

    for (int w = 0; w < REPORT_WORDS; w++) begin
      word = {$urandom, $urandom};
      unique case (w)
        0: begin
          word[31:0]  = seq;
          word[63:52] = '0;
          if (kind == END_UW_MISS) begin
            word[39:32] = STATUS_UW_MISS;
            word[47:40] = TRUNC_NONE;
          end else if (status.overflow) begin
            word[39:32] = STATUS_TRUNCATED;
            word[47:40] = TRUNC_OVERFLOW;
          end else if (kind == END_TRUNCATED) begin
            word[39:32] = STATUS_TRUNCATED;
            word[47:40] = TRUNC_REACQ;
          end else begin
            word[39:32] = STATUS_COMPLETE;
            word[47:40] = TRUNC_NONE;
          end
        end
        1: begin
          word[31:0] = 32'(status.delivered);
        end
        default: begin
        end
      endcase
      report_in.valid = 1'b1;
      report_in.data  = word;
      report_in.last  = (w == REPORT_WORDS - 1);
      next();
      if (gap_percent > 0 && $urandom_range(99) < gap_percent / 2) idle($urandom_range(2));
    end
  endtask

  task automatic send_random(int bursts, int max_symbols, int pair_mode, int gap_percent);
    bit   pair;
    int   symbols;
    end_e kind;
    for (int b = 0; b < bursts; b++) begin
      pair = (pair_mode == 2) ? 1'($urandom_range(1)) : 1'(pair_mode);
      symbols = $urandom_range(max_symbols, 1);
      unique case ($urandom_range(
          9
      ))
        0: kind = END_UW_MISS;
        1, 2: kind = END_TRUNCATED;
        default: kind = END_COMPLETE;
      endcase
      if (kind == END_UW_MISS) symbols = 0;
      send_burst(symbols, pair, kind, gap_percent);
    end
  endtask

  // Let the stream empty and every lost burst reach a summary
  task automatic drain();
    int quiet;
    sink_hold = 0;
    ready_percent = 100;
    quiet = 0;
    while (quiet < 20) begin
      next();
      if (expected.size() == 0 && !tvalid && !m_active && m_lost_count == 0) quiet++;
      else quiet = 0;
    end
    check(m_used == 0, $sformatf("model holds %0d words after the drain", m_used));
    check(u_dut.u_write.o_level == '0, "snf_out level not 0 after the drain");
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    open_in = '0;
    soft_in = '0;
    report_in = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    seq_state.delete();
    seq_sent.delete();
    seq_pair.delete();
    next_seq = 0;
  endtask

  // Fill the FIFO from empty with the sink stalled
  task automatic overflow_burst(bit pair);
    int values_per_symbol;
    int symbols;
    int room_symbols;
    values_per_symbol = pair ? 2 : 1;
    room_symbols = DATA_ROOM * KEEP_W / values_per_symbol;
    symbols = room_symbols + 900;
    sink_hold = 1;
    idle(4);
    check(tvalid == 0 && m_used == 0, "FIFO not empty before the overflow burst");
    send_burst(symbols, pair, END_COMPLETE, 0);
    check(int'(status.delivered) == room_symbols, $sformatf(
          "overflow burst delivered %0d symbols, expected %0d", status.delivered, room_symbols));
    check(status.overflow == 1'b1, "overflow flag not set after the overflow burst");
    $display("tb_out: %s burst of %0d symbols delivered %0d with the sink stalled",
             pair ? "DQPSK" : "DBPSK", symbols, status.delivered);
  endtask

  // Tests
  task automatic test_random(int bursts, int max_symbols, int pair_mode, int gap_percent,
                             int ready);
    ready_percent = ready;
    send_random(bursts, max_symbols, pair_mode, gap_percent);
    drain();
  endtask

  task automatic test_keep();
    ready_percent = 50;
    for (int n = 1; n <= 2 * KEEP_W; n++) begin
      send_burst(n, 0, END_COMPLETE, 20);
      send_burst(n, 0, END_TRUNCATED, 20);
    end
    for (int n = 1; n <= KEEP_W; n++) begin
      send_burst(n, 1, END_COMPLETE, 20);
      send_burst(n, 1, END_TRUNCATED, 20);
    end
    drain();
    for (int f = 1; f <= KEEP_W; f++) begin
      check(keep_seen[f], $sformatf("no last data word with %0d bytes", f));
    end
  endtask

  task automatic test_overflow();
    int dropped_before;
    ready_percent  = 100;
    dropped_before = total_dropped;
    overflow_burst(0);
    check(total_dropped - dropped_before == 900 / KEEP_W + ((900 % KEEP_W) != 0), $sformatf(
          "DBPSK overflow dropped %0d words", total_dropped - dropped_before));
    drain();
    dropped_before = total_dropped;
    overflow_burst(1);
    check(total_dropped - dropped_before == 900 * 2 / KEEP_W + ((900 * 2 % KEEP_W) != 0), $sformatf(
          "DQPSK overflow dropped %0d words", total_dropped - dropped_before));
    drain();
    ready_percent = 40;
    send_random(10, 40, 2, 20);
    drain();
    check(total_overflows == 2, $sformatf("%0d overflow events, expected 2", total_overflows));
  endtask

  task automatic test_lost();
    int lost_before;
    ready_percent = 100;
    overflow_burst(0);
    lost_before = total_lost;
    for (int b = 0; b < 6; b++) begin
      send_burst($urandom_range(40, 1), b[0], b == 3 ? END_UW_MISS : END_COMPLETE, 10);
      check(total_lost - lost_before == b + 1, "burst not lost with a full FIFO");
    end
    sink_hold = 0;
    ready_percent = 70;
    idle(20);
    send_random(8, 60, 2, 20);
    drain();
    check(summaries_seen == 1 && last_summary_first == 1 && last_summary_count == 6, $sformatf(
          "%0d summaries, last for %0d bursts from %0d",
          summaries_seen,
          last_summary_count,
          last_summary_first
          ));
  endtask

  // Let a held sink take exactly this many words
  task automatic sink_take(int words);
    sink_credit = words;
    while (sink_credit > 0) next();
    idle(2);
  endtask

  // Reservations at the edges of the room rule
  task automatic test_lost_edge();
    ready_percent = 100;

    // Open a burst in the cycle the summary takes the first free room
    overflow_burst(0);
    send_burst(5, 0, END_COMPLETE, 0);
    sink_credit = REPORT_WORDS;
    while (m_used > FIFO_DEPTH - REPORT_WORDS) next();
    send_burst(5, 1, END_COMPLETE, 0);
    check(total_lost == 2 && total_summaries == 1, "summary did not take the first free room");
    sink_take(REPORT_WORDS);
    check(total_summaries == 2, "second summary not written when room became free");
    send_burst(5, 0, END_UW_MISS, 0);
    drain();
    check(
        summary_log.size() == 3 && summary_log[0] == {32'd1, 32'd1} &&
          summary_log[1] == {32'd2, 32'd1} && summary_log[2] == {32'd3, 32'd1},
        "summaries not one per lost burst in order");

    // Exactly one report of room left, then one word less
    overflow_burst(1);
    sink_take(REPORT_WORDS);
    send_burst(6, 0, END_COMPLETE, 0);
    check(seq_state[next_seq-1] == SEQ_RESERVED && total_overflows == 3,
          "burst with exactly its report room not reserved with its data dropped");
    sink_take(REPORT_WORDS - 1);
    send_burst(6, 1, END_COMPLETE, 0);
    check(seq_state[next_seq-1] == SEQ_LOST, "burst reserved one word short");
    drain();
  endtask

  // Fill the FIFO with report-only frames, the most descriptors it can need
  task automatic test_desc_full();
    int frames;
    int most;
    frames = FIFO_DEPTH / REPORT_WORDS;
    sink_hold = 1;
    for (int b = 0; b < frames; b++) send_burst(0, 0, END_UW_MISS, 0);
    send_burst(3, 0, END_COMPLETE, 0);
    check(total_lost == 1, "report-only frames did not fill the FIFO");
    most = 0;
    sink_credit = 1;
    repeat (20) begin
      next();
      if (int'(u_dut.desc_count) > most) most = int'(u_dut.desc_count);
    end
    $display("tb_out: %0d descriptors held with %0d frames and a summary", most, frames);
    check(most == 1 + (FIFO_DEPTH - 1) / REPORT_WORDS, $sformatf(
          "%0d descriptors at most, expected the documented %0d",
          most,
          1 + (FIFO_DEPTH - 1) / REPORT_WORDS
          ));
    ready_percent = 30;
    send_random(20, 30, 2, 10);
    drain();
  endtask

  task automatic test_lost_slow();
    ready_percent = 2;
    send_random(160, 120, 2, 5);
    drain();
    $display("tb_out: %0d bursts, %0d lost, %0d summaries", next_seq, total_lost, summaries_seen);
    check(total_lost >= 10, "slow sink lost fewer than 10 bursts");
    check(summaries_seen >= 3, "slow sink produced fewer than 3 summaries");
    check(most_summaries_waiting >= 2, "never two summaries in the FIFO at once");
    $display("tb_out: up to %0d summaries waiting at once", most_summaries_waiting);
  endtask

  task automatic test_reset();
    ready_percent = 60;
    send_random(6, 50, 2, 20);

    // Cut a burst in the middle with words waiting and one offered
    sink_hold = 1;
    send_random(3, 40, 0, 0);
    send_burst(30, 1, END_COMPLETE, 0, 17);
    check(tvalid == 1'b1 && status.reserved, "no word offered before the reset");
    do_reset(2);

    // Open a burst in the first cycle after reset
    sink_hold = 0;
    ready_percent = 100;
    send_burst(12, 0, END_COMPLETE, 0);
    ready_percent = 50;
    send_random(6, 50, 2, 20);

    // Reset while the sink takes words
    ready_percent = 100;
    send_burst(200, 0, END_COMPLETE, 0, 120);
    do_reset(1);
    send_random(4, 30, 2, 10);
    drain();
  endtask

  task automatic test_throughput();
    int backlog;
    int run;
    overflow_burst(1);
    send_burst(20, 0, END_COMPLETE, 0);
    send_burst(20, 1, END_COMPLETE, 0);
    idle(10);
    backlog = expected.size();
    $display("tb_out: %0d words waiting at release", backlog);

    // Release and count back-to-back words
    sink_hold = 0;
    ready_percent = 100;
    run = 0;
    @(negedge clk);
    @(negedge clk);
    while (tvalid) begin
      run++;
      @(negedge clk);
    end
    check(run >= backlog, $sformatf("%0d words back to back of %0d waiting", run, backlog));
    drain();
    check(summaries_seen == 1, "no summary after the throughput burst");
  endtask

  task automatic test_latency();
    longint start;
    ready_percent = 100;
    idle(5);

    // Time from the closing symbol to TVALID
    open_in.valid = 1'b1;
    open_in.seq = next_seq;
    seq_sent[next_seq] = KEEP_W;
    seq_pair[next_seq] = 0;
    next_seq++;
    next();
    for (int i = 0; i < KEEP_W; i++) begin
      soft_in.valid = 1'b1;
      soft_in.soft0 = random_soft();
      soft_in.last  = (i == KEEP_W - 1);
      if (i == KEEP_W - 1) start = cycle;
      next();
    end
    while (!tvalid) @(negedge clk);
    check(cycle - start == longint'(DOC_LATENCY), $sformatf(
          "data word offered %0d cycles after its last value, documented %0d",
          cycle - start,
          DOC_LATENCY
          ));
    $display("tb_out: symbol to stream latency %0d cycles", cycle - start);

    // Report words follow back to back
    start = cycle;
    fork
      begin
        for (int w = 0; w < REPORT_WORDS; w++) begin
          report_in.valid = 1'b1;
          report_in.data = {
            32'h0, (w == 1) ? 32'(status.delivered) : 32'(w == 0 ? next_seq - 1 : w)
          };
          report_in.last = (w == REPORT_WORDS - 1);
          next();
        end
      end
      begin
        @(negedge clk);
        while (!(tvalid && tuser)) @(negedge clk);
        check(cycle - start == longint'(DOC_LATENCY), $sformatf(
              "report word offered %0d cycles after input", cycle - start));
        for (int w = 0; w < REPORT_WORDS; w++) begin
          check(tvalid && tuser, "report words not back to back");
          @(negedge clk);
        end
      end
    join
    drain();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "dbpsk";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_out: test %s, seed %0d", test_name, seed);

    watchdog_limit = 400000;
    cycle = 0;
    checks = 0;
    errors = 0;
    ready_percent = 100;
    sink_hold = 0;
    sink_credit = 0;
    next_seq = 0;
    keep_seen = 0;
    open_in = '0;
    soft_in = '0;
    report_in = '0;
    tready = 1'b0;
    model_reset();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    unique case (test_name)
      "dbpsk": test_random(80, 200, 0, 30, 60);
      "dqpsk": test_random(80, 120, 1, 30, 60);
      "full_rate": test_random(150, 40, 2, 0, 95);
      "mixed": test_random(200, 100, 2, 40, 30);
      "keep": test_keep();
      "overflow": test_overflow();
      "lost": test_lost();
      "lost_slow": test_lost_slow();
      "lost_edge": test_lost_edge();
      "desc_full": test_desc_full();
      "reset": test_reset();
      "throughput": test_throughput();
      "latency": test_latency();
      default: begin
        $display("TEST FAILED: unknown test '%s'", test_name);
        $finish;
      end
    endcase

    // Every sequence number ends in a report_in or a summary
    foreach (seq_state[s]) begin
      check(seq_state[s] == SEQ_REPORTED || seq_state[s] == SEQ_SUMMARISED, $sformatf(
            "sequence %0d ended in state %s", s, seq_state[s].name()));
    end
    check(expected.size() == 0, $sformatf("%0d expected words never seen", expected.size()));
    check(
        dut_symbols == total_symbols && dut_dropped == total_dropped &&
          dut_overflows == total_overflows && dut_lost == total_lost,
        $sformatf(
        "events symbol %0d dropped %0d overflow %0d lost %0d, expected %0d %0d %0d %0d",
        dut_symbols,
        dut_dropped,
        dut_overflows,
        dut_lost,
        total_symbols,
        total_dropped,
        total_overflows,
        total_lost
        ));

    $display("tb_out: %0d bursts, %0d words out, %0d symbols, %0d dropped words, %0d lost",
             next_seq, pops, total_symbols, total_dropped, total_lost);
    $display("tb_out: %0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
