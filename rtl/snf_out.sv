// Output FIFO and AXI4-Stream master

module snf_out
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Burst framing
    input  burst_open_t  i_open,
    input  soft_symbol_t i_soft,
    input  report_word_t i_report,
    output out_status_t  o_status,
    output out_event_t   o_event,

    // AXI4-Stream master
    output logic [AXIS_W-1:0] o_tdata,
    output logic [KEEP_W-1:0] o_tkeep,
    output logic              o_tlast,
    output logic              o_tuser,
    output logic              o_tvalid,
    input  logic              i_tready
);

  localparam int ADDR_W = $clog2(FIFO_DEPTH);
  localparam int PTR_W = ADDR_W + 1;
  localparam int HELD_W = ADDR_W + 1;
  localparam int FILL_W = $clog2(KEEP_W);
  localparam int COUNT_W = 2;

  // Every frame but the one being read holds at least its report words
  localparam int DESC_DEPTH = 1 + (FIFO_DEPTH - 1) / REPORT_WORDS;
  localparam int DESC_W = 1 + ADDR_W + FILL_W;
  localparam int DESC_COUNT_W = $clog2(DESC_DEPTH + 1);

  // Write port
  logic                    we;
  logic [      ADDR_W-1:0] waddr;
  logic [      AXIS_W-1:0] wdata;
  logic [       PTR_W-1:0] commit;
  logic [       PTR_W-1:0] alloc;
  logic [      HELD_W-1:0] level;

  // Descriptors
  logic                    desc_push;
  logic                    desc_push_summary;
  logic [      ADDR_W-1:0] desc_push_words;
  logic [      FILL_W-1:0] desc_push_fill;
  logic                    desc_pop;
  logic                    desc_valid;
  logic [      DESC_W-1:0] desc_head;
  logic [DESC_COUNT_W-1:0] desc_count;

  // Read port and stream buffer
  logic                    re;
  logic [      ADDR_W-1:0] raddr;
  logic [      AXIS_W-1:0] rdata;
  logic [       PTR_W-1:0] read_ptr;
  logic                    buffer_valid;
  logic [      AXIS_W-1:0] buffer_data;
  logic [      KEEP_W-1:0] buffer_keep;
  logic                    buffer_last;
  logic                    buffer_user;
  logic [     COUNT_W-1:0] buffer_count;
  logic                    pop;

  if (FIFO_DEPTH != (1 << ADDR_W)) begin : g_depth_check
    $error("snf_out: FIFO_DEPTH must be a power of two");
  end

  snf_out_write u_write (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_open        (i_open),
      .i_soft        (i_soft),
      .i_report      (i_report),
      .o_status      (o_status),
      .o_event       (o_event),
      .i_pop         (pop),
      .o_we          (we),
      .o_waddr       (waddr),
      .o_wdata       (wdata),
      .o_commit      (commit),
      .o_alloc       (alloc),
      .o_desc_push   (desc_push),
      .o_desc_summary(desc_push_summary),
      .o_desc_words  (desc_push_words),
      .o_desc_fill   (desc_push_fill),
      .o_level       (level)
  );

  snf_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(AXIS_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_wmask('1),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  snf_out_desc #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(DESC_W)
  ) u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (desc_push),
      .i_data ({desc_push_summary, desc_push_words, desc_push_fill}),
      .i_pop  (desc_pop),
      .o_valid(desc_valid),
      .o_data (desc_head),
      .o_count(desc_count)
  );

  snf_out_read u_read (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_commit      (commit),
      .i_desc_valid  (desc_valid),
      .i_desc_summary(desc_head[DESC_W-1]),
      .i_desc_words  (desc_head[FILL_W+:ADDR_W]),
      .i_desc_fill   (desc_head[FILL_W-1:0]),
      .o_desc_pop    (desc_pop),
      .o_re          (re),
      .o_raddr       (raddr),
      .i_rdata       (rdata),
      .i_count       (buffer_count),
      .i_pop         (pop),
      .o_valid       (buffer_valid),
      .o_data        (buffer_data),
      .o_keep        (buffer_keep),
      .o_last        (buffer_last),
      .o_user        (buffer_user),
      .o_read_ptr    (read_ptr)
  );

  snf_out_axis u_axis (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (buffer_valid),
      .i_data  (buffer_data),
      .i_keep  (buffer_keep),
      .i_last  (buffer_last),
      .i_user  (buffer_user),
      .o_count (buffer_count),
      .o_pop   (pop),
      .o_tdata (o_tdata),
      .o_tkeep (o_tkeep),
      .o_tlast (o_tlast),
      .o_tuser (o_tuser),
      .o_tvalid(o_tvalid),
      .i_tready(i_tready)
  );

`ifndef SYNTHESIS
  logic [PTR_W-1:0] unread;

  assign unread = alloc - read_ptr;

  // No word is overwritten before it is read
  a_unread_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unread <= PTR_W'(FIFO_DEPTH))
  else $error("snf_out: %0d words allocated and unread", unread);

  a_unread_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) HELD_W'(unread) <= level)
  else $error("snf_out: %0d unread words but a level of %0d", unread, level);

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) we && re |-> waddr != raddr)
  else $error("snf_out: read and write of word %0d in one cycle", waddr);

  // Data never takes the room still owed to the running burst's report
  a_report_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_status.reserved |-> 32'(unread) + REPORT_WORDS - 32'(u_write.report_count_r) <= FIFO_DEPTH)
  else $error("snf_out: report room of the running burst taken");

  a_commit_between :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (commit - read_ptr) <= (alloc - read_ptr))
  else $error("snf_out: commit pointer outside the unread words");

  // Descriptor sizing
  a_desc_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_count <= DESC_COUNT_W'(DESC_DEPTH))
  else $error("snf_out: %0d descriptors", desc_count);

  a_desc_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      desc_count > 1 |-> 32'(level) >= 1 + REPORT_WORDS * (32'(desc_count) - 1))
  else $error("snf_out: %0d descriptors for a level of %0d", desc_count, level);

  a_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_status, o_event, o_tvalid, o_tdata, o_tkeep, o_tlast, o_tuser}
  ))
  else $error("snf_out: X on an output");
`endif

endmodule
