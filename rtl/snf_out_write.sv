// Output write side: reservation, packing and FIFO accounting

module snf_out_write
  import snf_pkg::*;
#(
    localparam int ADDR_W = $clog2(FIFO_DEPTH),
    localparam int PTR_W  = ADDR_W + 1,
    localparam int HELD_W = ADDR_W + 1,
    localparam int FILL_W = $clog2(KEEP_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Burst framing
    input  burst_open_t  i_open,
    input  soft_symbol_t i_soft,
    input  report_word_t i_report,
    output out_status_t  o_status,
    output out_event_t   o_event,

    // Stream words leaving the block
    input logic i_pop,

    // FIFO write port
    output logic              o_we,
    output logic [ADDR_W-1:0] o_waddr,
    output logic [AXIS_W-1:0] o_wdata,

    // Closed words and the next free address
    output logic [PTR_W-1:0] o_commit,
    output logic [PTR_W-1:0] o_alloc,

    // Descriptor of a frame whose data words are complete
    output logic              o_desc_push,
    output logic              o_desc_summary,
    output logic [ADDR_W-1:0] o_desc_words,
    output logic [FILL_W-1:0] o_desc_fill,

    // Words held or reserved
    output logic [HELD_W-1:0] o_level
);

  localparam int POS_W = FILL_W + 1;
  localparam int REPORT_W = $clog2(REPORT_WORDS + 1);
  localparam int CLOSE_W = 2;
  localparam int DELTA_W = 5;
  localparam logic [HELD_W-1:0] LEVEL_FULL = HELD_W'(FIFO_DEPTH);
  localparam logic [HELD_W-1:0] ROOM_ONE = HELD_W'(FIFO_DEPTH - REPORT_WORDS);
  localparam logic [POS_W-1:0] POS_FULL = POS_W'(KEEP_W);
  localparam logic [FILL_W-1:0] FILL_ALL = '1;

  // Burst state
  logic                             reserved_r;
  logic                             data_done_r;
  logic                             drop_r;
  logic        [      REPORT_W-1:0] report_count_r;
  logic        [DATA_SYMBOLS_W-1:0] delivered_r;

  // Packer
  logic        [        FILL_W-1:0] pos_r;
  logic        [        ADDR_W-1:0] word_addr_r;
  logic        [        ADDR_W-1:0] frame_words_r;

  // FIFO accounting
  logic        [         PTR_W-1:0] alloc_r;
  logic        [         PTR_W-1:0] commit_r;
  logic        [        HELD_W-1:0] level_r;

  // Lost bursts
  logic        [         SEQ_W-1:0] lost_count_r;
  logic        [         SEQ_W-1:0] lost_seq_r;

  // Write stage
  logic                             we_r;
  logic        [        ADDR_W-1:0] waddr_r;
  logic        [        AXIS_W-1:0] wdata_r;
  logic        [       CLOSE_W-1:0] close_r;

  out_event_t                       event_r;

  // Reservation
  logic                             summary_pending;
  logic                             room_one;
  logic                             summary_commit;
  logic                             reserve;
  logic                             lose;

  // Data symbols
  logic                             soft_take;
  logic                             word_start;
  logic                             word_open;
  logic                             full;
  logic                             drop_now;
  logic                             deliver;
  logic                             alloc;
  logic        [         POS_W-1:0] pos_sum;
  logic                             word_close;
  logic        [        AXIS_W-1:0] word_nxt;
  logic        [        ADDR_W-1:0] frame_words_nxt;

  // Report words
  logic                             report_take;
  logic                             data_end_soft;
  logic                             data_end_report;

  logic signed [       DELTA_W-1:0] level_delta;

  // Room checks against the count at the start of the cycle
  assign summary_pending = (lost_count_r != '0);
  assign room_one = (level_r <= ROOM_ONE);
  assign full = (level_r == LEVEL_FULL);

  // Give free room to a waiting summary before any reservation. Words leave
  // one per cycle, so a record is committed as soon as one report fits and a
  // burst that opens while a record is pending never finds room for itself.
  assign summary_commit = summary_pending && room_one;
  assign reserve = i_open.valid && !summary_pending && room_one;
  assign lose = i_open.valid && !reserve;

  // Place data values
  assign soft_take = i_soft.valid && reserved_r && !data_done_r;
  assign word_start = (pos_r == '0);
  assign word_open = !word_start && !drop_r;
  assign drop_now = soft_take && word_start && !drop_r && full;
  assign deliver = soft_take && !drop_r && !drop_now;
  assign alloc = deliver && word_start;
  assign pos_sum = POS_W'(pos_r) + (i_soft.pair ? POS_W'(2) : POS_W'(1));
  assign word_close = (pos_sum == POS_FULL) || i_soft.last;
  assign data_end_soft = soft_take && i_soft.last;

  // The write register holds the open word, because nothing else is written
  // while a burst's data words are being filled.
  always_comb begin
    word_nxt = word_start ? '0 : wdata_r;
    for (int k = 0; k < KEEP_W; k++) begin
      if (FILL_W'(k) == pos_r) word_nxt[8*k+:8] = 8'(i_soft.soft0);
      if (i_soft.pair && FILL_W'(k) == pos_r + 1'b1) word_nxt[8*k+:8] = 8'(i_soft.soft1);
    end
  end

  assign frame_words_nxt = frame_words_r + ADDR_W'(alloc);

  // Take report words
  assign report_take = i_report.valid && reserved_r;
  assign data_end_report = report_take && !data_done_r;

  // Count words held or reserved. A reservation and a summary never meet
  // (one needs a pending record, the other its absence), and neither meets a
  // data word, so the step is one constant.
  always_comb begin
    unique case ({
      reserve || summary_commit, alloc, i_pop
    })
      3'b001:  level_delta = -DELTA_W'(1);
      3'b010:  level_delta = DELTA_W'(1);
      3'b100:  level_delta = DELTA_W'(REPORT_WORDS);
      3'b101:  level_delta = DELTA_W'(REPORT_WORDS - 1);
      default: level_delta = DELTA_W'(0);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r     <= 1'b0;
      data_done_r    <= 1'b0;
      drop_r         <= 1'b0;
      report_count_r <= '0;
      delivered_r    <= '0;
      pos_r          <= '0;
      word_addr_r    <= '0;
      frame_words_r  <= '0;
      alloc_r        <= '0;
      commit_r       <= '0;
      level_r        <= '0;
      lost_count_r   <= '0;
      lost_seq_r     <= '0;
      we_r           <= 1'b0;
      waddr_r        <= '0;
      wdata_r        <= '0;
      close_r        <= '0;
      event_r        <= '0;
    end else begin
      level_r  <= level_r + HELD_W'(level_delta);
      commit_r <= commit_r + PTR_W'(close_r);
      we_r     <= 1'b0;
      close_r  <= '0;

      // Open a burst
      if (i_open.valid) begin
        reserved_r     <= reserve;
        data_done_r    <= 1'b0;
        drop_r         <= 1'b0;
        report_count_r <= '0;
        delivered_r    <= '0;
        pos_r          <= '0;
        frame_words_r  <= '0;
      end

      // Record a lost burst, or start a new record after a summary
      if (lose) begin
        if (summary_commit || !summary_pending) begin
          lost_count_r <= SEQ_W'(1);
          lost_seq_r   <= i_open.seq;
        end else begin
          lost_count_r <= lost_count_r + 1'b1;
        end
      end else if (summary_commit) begin
        lost_count_r <= '0;
      end

      // Write the summary as one word, expanded on the read side
      if (summary_commit) begin
        we_r    <= 1'b1;
        waddr_r <= alloc_r[ADDR_W-1:0];
        wdata_r <= {lost_count_r, lost_seq_r};
        close_r <= CLOSE_W'(1);
        alloc_r <= alloc_r + 1'b1;
      end

      // Pack data values, writing the open word after every symbol
      if (soft_take) begin
        pos_r <= word_close ? '0 : FILL_W'(pos_sum);
        if (drop_now) drop_r <= 1'b1;
        if (i_soft.last) data_done_r <= 1'b1;
      end
      if (deliver) begin
        frame_words_r <= frame_words_nxt;
        delivered_r   <= delivered_r + 1'b1;
        we_r          <= 1'b1;
        waddr_r       <= alloc ? alloc_r[ADDR_W-1:0] : word_addr_r;
        wdata_r       <= word_nxt;
        close_r       <= CLOSE_W'(word_close);
      end
      if (alloc) begin
        word_addr_r <= alloc_r[ADDR_W-1:0];
        alloc_r     <= alloc_r + 1'b1;
      end

      // Write report words into the reserved room
      if (report_take) begin
        we_r           <= 1'b1;
        waddr_r        <= alloc_r[ADDR_W-1:0];
        wdata_r        <= i_report.data;
        close_r        <= (data_end_report && word_open) ? CLOSE_W'(2) : CLOSE_W'(1);
        alloc_r        <= alloc_r + 1'b1;
        report_count_r <= report_count_r + 1'b1;
        data_done_r    <= 1'b1;
        pos_r          <= '0;
        if (i_report.last) reserved_r <= 1'b0;
      end

      event_r.symbol       <= deliver;
      event_r.dropped_word <= soft_take && word_start && (drop_r || full);
      event_r.overflow     <= drop_now;
      event_r.lost_burst   <= lose;
    end
  end

  // Describe the frame when its data words end
  always_comb begin
    o_desc_push    = 1'b0;
    o_desc_summary = 1'b0;
    o_desc_words   = frame_words_r;
    o_desc_fill    = FILL_ALL;
    if (summary_commit) begin
      o_desc_push    = 1'b1;
      o_desc_summary = 1'b1;
      o_desc_words   = '0;
    end else if (data_end_soft) begin
      o_desc_push  = 1'b1;
      o_desc_words = frame_words_nxt;
      if (deliver) o_desc_fill = pos_r + FILL_W'(i_soft.pair);
    end else if (data_end_report) begin
      o_desc_push = 1'b1;
      if (word_open) o_desc_fill = pos_r - 1'b1;
    end
  end

  assign o_status.reserved  = reserved_r;
  assign o_status.overflow  = drop_r;
  assign o_status.delivered = delivered_r;
  assign o_event            = event_r;
  assign o_we               = we_r;
  assign o_waddr            = waddr_r;
  assign o_wdata            = wdata_r;
  assign o_commit           = commit_r;
  assign o_alloc            = alloc_r;
  assign o_level            = level_r;

`ifndef SYNTHESIS
  // Input protocol of the burst framing
  a_open_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open.valid |-> !i_soft.valid && !i_report.valid)
  else $error("snf_out_write: symbol or report word in the cycle of a burst opening");

  a_open_after_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open.valid |-> !reserved_r)
  else $error("snf_out_write: burst opened before the previous report ended");

  a_soft_or_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_soft.valid && i_report.valid))
  else $error("snf_out_write: symbol and report word in one cycle");

  a_soft_before_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_soft.valid && reserved_r |-> !data_done_r)
  else $error("snf_out_write: symbol after the end of the burst's data");

  a_pair_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) soft_take && i_soft.pair |-> !pos_r[0])
  else $error("snf_out_write: DQPSK pair would straddle two words");

  // Room rules
  a_level_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_FULL)
  else $error("snf_out_write: %0d words held or reserved", level_r);

  a_report_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report_take |-> report_count_r < REPORT_W'(REPORT_WORDS))
  else $error("snf_out_write: more report words than reserved");

  a_report_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report_take && i_report.last |-> report_count_r == REPORT_W'(REPORT_WORDS - 1))
  else $error("snf_out_write: report of %0d words", report_count_r + 1'b1);

  a_pending_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) summary_pending |-> level_r >= ROOM_ONE)
  else $error("snf_out_write: lost-burst record pending with %0d words held", level_r);

  a_pending_between_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) summary_pending |-> !reserved_r)
  else $error("snf_out_write: lost-burst record pending during a reserved burst");

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {summary_commit, deliver, report_take}
  ))
  else $error("snf_out_write: two writes in one cycle");

  // Counts
  a_commit_behind_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_r - commit_r == PTR_W'(close_r) + PTR_W'(word_open))
  else $error("snf_out_write: commit pointer %0d, allocation %0d", commit_r, alloc_r);

  a_level_sources :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {reserve, summary_commit, alloc}
  ))
  else $error("snf_out_write: two level steps in one cycle");

  a_delivered_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deliver && !i_open.valid |=> delivered_r == $past(
      delivered_r
  ) + 1'b1)
  else $error("snf_out_write: delivered count did not follow a delivered symbol");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_status, o_event, o_we, o_commit, o_level, o_desc_push}
  ))
  else $error("snf_out_write: X on an output");
`endif

endmodule
