// Output FIFO properties

module snf_out_props
  import snf_pkg::*;
#(
    localparam int ADDR_W = $clog2(FIFO_DEPTH),
    localparam int PTR_W  = ADDR_W + 1
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic [ PTR_W-1:0] commit,
    input logic [ PTR_W-1:0] alloc,
    input logic [ PTR_W-1:0] read_ptr,
    input logic              reserved,
    input logic [       2:0] report_count,
    input logic [AXIS_W-1:0] o_tdata,
    input logic [KEEP_W-1:0] o_tkeep,
    input logic              o_tlast,
    input logic              o_tuser,
    input logic              o_tvalid,
    input logic              i_tready,
    // Burst framing, for the input rules
    input logic              open_valid,
    input logic              soft_valid,
    input logic              soft_pair,
    input logic              report_valid,
    input logic              report_last,
    input logic              data_done,
    input logic              pos_odd
);

  localparam int WORD_W = AXIS_W + KEEP_W + 2;

  // Cycles a closed word may wait for the read pointer while TREADY is high
  localparam int PROGRESS_BOUND = 6;

  logic [ PTR_W-1:0] unread;
  logic [ PTR_W-1:0] closed;
  logic [ PTR_W-1:0] write_offset;
  logic [WORD_W-1:0] word_out;

  assign unread = alloc - read_ptr;
  assign closed = commit - read_ptr;
  assign write_offset = {1'b0, waddr - read_ptr[ADDR_W-1:0]};
  assign word_out = {o_tdata, o_tkeep, o_tlast, o_tuser};

  // Previous cycle
  logic              run_r;
  logic              hold_r;
  logic [WORD_W-1:0] word_out_r;
  logic [ PTR_W-1:0] read_ptr_r;

  always_ff @(posedge i_clk) begin
    run_r      <= i_rst_n;
    hold_r     <= o_tvalid && !i_tready;
    word_out_r <= word_out;
    read_ptr_r <= read_ptr;
  end

  // Count cycles a closed word waits with TREADY high
  logic [3:0] stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || closed == '0 || !i_tready || read_ptr != read_ptr_r) stall_r <= '0;
    else if (stall_r != '1) stall_r <= stall_r + 4'd1;
  end

`ifdef FORMAL
  // Start in reset
  logic init = 1'b1;

  always_ff @(posedge i_clk) init <= 1'b0;

  always_comb if (init) assume (!i_rst_n);

  // Input rules of the burst framing, as snf_burst keeps them
  f_open_alone :
  assume property (@(posedge i_clk) !(i_rst_n && open_valid && (soft_valid || report_valid)));

  f_open_after_report :
  assume property (@(posedge i_clk) !(i_rst_n && open_valid && reserved));

  f_soft_or_report :
  assume property (@(posedge i_clk) !(i_rst_n && soft_valid && report_valid));

  f_soft_before_report :
  assume property (@(posedge i_clk) !(i_rst_n && soft_valid && reserved && data_done));

  f_pair_aligned :
  assume property (@(posedge i_clk) !(i_rst_n && soft_valid && reserved && soft_pair && pos_odd));

  f_report_length :
  assume property (@(posedge i_clk) !(i_rst_n && report_valid && reserved &&
      (report_last != (report_count == 3'(REPORT_WORDS - 1)))));

  // Nothing lost: no unread word is overwritten, no closed word is written
  f_unread_bound :
  assert property (@(posedge i_clk) !(i_rst_n && unread > PTR_W'(FIFO_DEPTH)));

  f_closed_kept :
  assert property (@(posedge i_clk) !(i_rst_n && we && write_offset < closed));

  // Nothing duplicated or reordered: words are read in pointer order, closed only
  f_read_closed :
  assert property (@(posedge i_clk) !(i_rst_n && re && closed == '0));

  f_read_in_order :
  assert property (@(posedge i_clk) !(i_rst_n && re && raddr != read_ptr[ADDR_W-1:0]));

  f_read_step :
  assert property (@(posedge i_clk) !(i_rst_n && run_r && read_ptr != read_ptr_r &&
      read_ptr != read_ptr_r + PTR_W'(1)));

  f_closed_within :
  assert property (@(posedge i_clk) !(i_rst_n && closed > unread));

  // Reserved report room never taken by data
  f_report_room :
  assert property (@(posedge i_clk) !(i_rst_n && reserved &&
      32'(unread) + REPORT_WORDS - 32'(report_count) > FIFO_DEPTH));

  // Word held under backpressure
  f_hold :
  assert property (@(posedge i_clk) !(i_rst_n && run_r && hold_r &&
      (!o_tvalid || word_out != word_out_r)));

  // Progress: a closed word is read within PROGRESS_BOUND cycles of TREADY
  f_progress :
  assert property (@(posedge i_clk) !(i_rst_n && 32'(stall_r) >= PROGRESS_BOUND));
`else
  a_unread_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unread <= PTR_W'(FIFO_DEPTH))
  else $error("snf_out_props: %0d words unread", unread);

  a_closed_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) we |-> write_offset >= closed)
  else $error("snf_out_props: write to closed unread word %0d", waddr);

  a_read_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) re |-> closed != '0)
  else $error("snf_out_props: read of a word that is not closed");

  a_read_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) re |-> raddr == read_ptr[ADDR_W-1:0])
  else $error("snf_out_props: read of word %0d out of order", raddr);

  a_read_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r |-> read_ptr == read_ptr_r || read_ptr == read_ptr_r + PTR_W'(1))
  else $error("snf_out_props: read pointer jumped");

  a_closed_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closed <= unread)
  else $error("snf_out_props: %0d closed of %0d unread", closed, unread);

  a_report_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserved |-> 32'(unread) + REPORT_WORDS - 32'(report_count) <= FIFO_DEPTH)
  else $error("snf_out_props: report room taken by data");

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && word_out == $past(
      word_out
  ))
  else $error("snf_out_props: stream word changed under backpressure");

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(stall_r) < PROGRESS_BOUND)
  else $error("snf_out_props: closed word waited %0d cycles with TREADY high", stall_r);
`endif

endmodule

bind snf_out snf_out_props u_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .we          (we),
    .waddr       (waddr),
    .re          (re),
    .raddr       (raddr),
    .commit      (commit),
    .alloc       (alloc),
    .read_ptr    (read_ptr),
    .reserved    (o_status.reserved),
    .report_count(u_write.report_count_r),
    .o_tdata     (o_tdata),
    .o_tkeep     (o_tkeep),
    .o_tlast     (o_tlast),
    .o_tuser     (o_tuser),
    .o_tvalid    (o_tvalid),
    .i_tready    (i_tready),
    .open_valid  (i_open.valid),
    .soft_valid  (i_soft.valid),
    .soft_pair   (i_soft.pair),
    .report_valid(i_report.valid),
    .report_last (i_report.last),
    .data_done   (u_write.data_done_r),
    .pos_odd     (u_write.pos_r[0])
);
