// Output read side: frame sequencing and word formatting

module snf_out_read
  import snf_pkg::*;
#(
    localparam int ADDR_W  = $clog2(FIFO_DEPTH),
    localparam int PTR_W   = ADDR_W + 1,
    localparam int FILL_W  = $clog2(KEEP_W),
    localparam int COUNT_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Closed words from the write side
    input logic [PTR_W-1:0] i_commit,

    // Head descriptor
    input  logic              i_desc_valid,
    input  logic              i_desc_summary,
    input  logic [ADDR_W-1:0] i_desc_words,
    input  logic [FILL_W-1:0] i_desc_fill,
    output logic              o_desc_pop,

    // FIFO read port
    output logic              o_re,
    output logic [ADDR_W-1:0] o_raddr,
    input  logic [AXIS_W-1:0] i_rdata,

    // Output buffer
    input  logic [COUNT_W-1:0] i_count,
    input  logic               i_pop,
    output logic               o_valid,
    output logic [ AXIS_W-1:0] o_data,
    output logic [ KEEP_W-1:0] o_keep,
    output logic               o_last,
    output logic               o_user,

    // Next word to read
    output logic [PTR_W-1:0] o_read_ptr
);

  localparam int WORD_INDEX_W = $clog2(REPORT_WORDS);
  localparam logic [WORD_INDEX_W-1:0] INDEX_LAST = WORD_INDEX_W'(REPORT_WORDS - 1);
  localparam logic [WORD_INDEX_W-1:0] INDEX_COUNT = WORD_INDEX_W'(1);

  typedef enum logic [1:0] {
    FORMAT_RAW,
    FORMAT_SEQ,
    FORMAT_COUNT,
    FORMAT_ZERO
  } format_e;

  typedef struct packed {
    logic              valid;
    format_e           format;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              user;
  } tag_t;

  logic    [       PTR_W-1:0] read_ptr_r;
  logic    [      ADDR_W-1:0] frame_read_r;
  logic    [      ADDR_W-1:0] frame_next_r;
  logic    [WORD_INDEX_W-1:0] index_r;
  tag_t                       tag_r;

  logic                       available;
  logic                       summary;
  logic                       more_data;
  logic                       data;
  logic                       data_last;
  logic                       need_ram;
  logic                       frame_end;
  logic                       room;
  logic                       fetch;
  logic                       advance;
  logic    [      KEEP_W-1:0] fill_keep;
  format_e                    format;

  // Decide what the next stream word is
  assign available = (read_ptr_r != i_commit);
  assign summary = i_desc_valid && i_desc_summary;
  assign more_data = !i_desc_valid || (frame_read_r != i_desc_words);
  assign data = !summary && more_data;
  assign data_last = i_desc_valid && (frame_next_r == i_desc_words);
  assign need_ram = !summary || (index_r <= INDEX_COUNT);
  assign frame_end = !data && (index_r == INDEX_LAST);

  // Fetch while the buffer has room for the word in flight
  assign room = (i_count == '0) || (i_count == COUNT_W'(1) && !tag_r.valid) || i_pop;
  assign fetch = room && (!need_ram || available);

  // Stay on the summary word until its count is read
  assign advance = fetch && need_ram && !(summary && index_r != INDEX_COUNT);

  always_comb begin
    for (int k = 0; k < KEEP_W; k++) fill_keep[k] = (FILL_W'(k) <= i_desc_fill);
  end

  always_comb begin
    if (!summary) format = FORMAT_RAW;
    else if (index_r == '0) format = FORMAT_SEQ;
    else if (index_r == INDEX_COUNT) format = FORMAT_COUNT;
    else format = FORMAT_ZERO;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r   <= '0;
      frame_read_r <= '0;
      frame_next_r <= ADDR_W'(1);
      index_r      <= '0;
      tag_r        <= '0;
    end else begin
      tag_r.valid <= fetch;
      if (fetch) begin
        tag_r.format <= format;
        tag_r.keep   <= (data && data_last) ? fill_keep : '1;
        tag_r.last   <= frame_end;
        tag_r.user   <= !data;
      end

      if (advance) read_ptr_r <= read_ptr_r + 1'b1;

      // Step through the frame
      if (fetch && data) begin
        frame_read_r <= frame_read_r + 1'b1;
        frame_next_r <= frame_next_r + 1'b1;
      end
      if (fetch && !data) index_r <= index_r + 1'b1;
      if (fetch && frame_end) begin
        frame_read_r <= '0;
        frame_next_r <= ADDR_W'(1);
        index_r      <= '0;
      end
    end
  end

  // Format the word read last cycle
  always_comb begin
    unique case (tag_r.format)
      FORMAT_SEQ: o_data = {16'h0, TRUNC_LOST, STATUS_LOST, i_rdata[SEQ_W-1:0]};
      FORMAT_COUNT: o_data = {32'h0, i_rdata[AXIS_W-1:SEQ_W]};
      FORMAT_ZERO: o_data = '0;
      default: o_data = i_rdata;
    endcase
  end

  assign o_valid    = tag_r.valid;
  assign o_keep     = tag_r.keep;
  assign o_last     = tag_r.last;
  assign o_user     = tag_r.user;
  assign o_desc_pop = fetch && frame_end;
  assign o_re       = fetch && need_ram;
  assign o_raddr    = read_ptr_r[ADDR_W-1:0];
  assign o_read_ptr = read_ptr_r;

`ifndef SYNTHESIS
  a_read_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_re |-> available)
  else $error("snf_out_read: read of a word that is not closed");

  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 3'(i_count) + 3'(tag_r.valid) <= 3'd2)
  else $error("snf_out_read: more words in flight than the buffer holds");

  a_frame_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_valid && !i_desc_summary |-> frame_read_r <= i_desc_words)
  else $error("snf_out_read: %0d data words read of a frame of %0d", frame_read_r, i_desc_words);

  a_next_tracks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_next_r == frame_read_r + 1'b1)
  else $error("snf_out_read: frame counters out of step");

  a_index_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) index_r != '0 |-> !data)
  else $error("snf_out_read: data word after the report started");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_re, o_desc_pop, o_valid}
  ) && (!o_re || !$isunknown(
      o_raddr
  )))
  else $error("snf_out_read: X on a control output");
`endif

endmodule
