// Stream buffer properties

module snf_out_axis_props
  import snf_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_valid,
    input logic [AXIS_W-1:0] i_data,
    input logic [KEEP_W-1:0] i_keep,
    input logic              i_last,
    input logic              i_user,
    input logic [       1:0] o_count,
    input logic              o_pop,
    input logic [AXIS_W-1:0] o_tdata,
    input logic [KEEP_W-1:0] o_tkeep,
    input logic              o_tlast,
    input logic              o_tuser,
    input logic              o_tvalid,
    input logic              i_tready,
    input logic              skid_valid,
    input logic [AXIS_W-1:0] skid_data,
    input logic [KEEP_W-1:0] skid_keep,
    input logic              skid_last,
    input logic              skid_user
);

  localparam int WORD_W = AXIS_W + KEEP_W + 2;
  localparam int SEQ_W = 4;

  logic [WORD_W-1:0] word_in;
  logic [WORD_W-1:0] word_out;
  logic              full;

  assign word_in  = {i_data, i_keep, i_last, i_user};
  assign word_out = {o_tdata, o_tkeep, o_tlast, o_tuser};
  assign full     = (o_count == 2'd2) && !o_pop;

  // Previous cycle
  logic              run_r;
  logic              hold_r;
  logic [WORD_W-1:0] word_out_r;

  always_ff @(posedge i_clk) begin
    run_r      <= i_rst_n;
    hold_r     <= o_tvalid && !i_tready;
    word_out_r <= word_out;
  end

`ifdef FORMAL
  // Start in reset
  logic init = 1'b1;

  always_ff @(posedge i_clk) init <= 1'b0;

  always_comb if (init) assume (!i_rst_n);

  // The read stage never offers a word to a full buffer
  f_no_overrun :
  assume property (@(posedge i_clk) !(i_rst_n && i_valid && full));

  // Count words in and out, and follow one word chosen by the solver
  logic              pick;
  logic [ SEQ_W-1:0] in_seq_r;
  logic [ SEQ_W-1:0] out_seq_r;
  logic              tracking_r;
  logic [ SEQ_W-1:0] track_seq_r;
  logic [WORD_W-1:0] track_word_r;
  logic [ SEQ_W-1:0] ahead;
  logic              track_out;

  assign ahead     = track_seq_r - out_seq_r;
  assign track_out = tracking_r && o_pop && (ahead == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq_r   <= '0;
      out_seq_r  <= '0;
      tracking_r <= 1'b0;
    end else begin
      in_seq_r  <= in_seq_r + SEQ_W'(i_valid);
      out_seq_r <= out_seq_r + SEQ_W'(o_pop);
      if (track_out) tracking_r <= 1'b0;
      if (i_valid && pick && !tracking_r) begin
        tracking_r   <= 1'b1;
        track_seq_r  <= in_seq_r;
        track_word_r <= word_in;
      end
    end
  end

  // Nothing lost or duplicated: every word taken is held until it leaves
  f_count :
  assert property (@(posedge i_clk) !(i_rst_n && (in_seq_r - out_seq_r) != SEQ_W'(o_count)));

  // The chosen word leaves in its place and unchanged
  f_track_order :
  assert property (@(posedge i_clk) !(i_rst_n && tracking_r && ahead >= SEQ_W'(o_count)));

  f_track_head :
  assert property (@(posedge i_clk) !(i_rst_n && tracking_r && ahead == '0 && word_out != track_word_r));

  f_track_skid :
  assert property (@(posedge i_clk) !(i_rst_n && tracking_r && ahead == SEQ_W'(1) &&
      {skid_data, skid_keep, skid_last, skid_user} != track_word_r));

  f_track_out :
  assert property (@(posedge i_clk) !(i_rst_n && track_out && word_out != track_word_r));

  // Word held under backpressure
  f_hold :
  assert property (@(posedge i_clk) !(i_rst_n && run_r && hold_r &&
      (!o_tvalid || word_out != word_out_r)));

  f_skid_behind_head :
  assert property (@(posedge i_clk) !(i_rst_n && skid_valid && !o_tvalid));
`else
  // Reference queue of the words taken
  logic [WORD_W-1:0] expected[$];
  logic [WORD_W-1:0] front;

  assign front = (expected.size() != 0) ? expected[0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected.delete();
    end else begin
      if (o_pop && expected.size() != 0) void'(expected.pop_front());
      if (i_valid) expected.push_back(word_in);
    end
  end

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_count) == expected.size())
  else
    $error("snf_out_axis_props: %0d words held, %0d taken and not sent", o_count, expected.size());

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop |-> word_out == front)
  else $error("snf_out_axis_props: word sent out of order or changed");

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && word_out == $past(
      word_out
  ))
  else $error("snf_out_axis_props: word changed under backpressure");
`endif

endmodule

bind snf_out_axis snf_out_axis_props u_props (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (i_valid),
    .i_data    (i_data),
    .i_keep    (i_keep),
    .i_last    (i_last),
    .i_user    (i_user),
    .o_count   (o_count),
    .o_pop     (o_pop),
    .o_tdata   (o_tdata),
    .o_tkeep   (o_tkeep),
    .o_tlast   (o_tlast),
    .o_tuser   (o_tuser),
    .o_tvalid  (o_tvalid),
    .i_tready  (i_tready),
    .skid_valid(skid_r.valid),
    .skid_data (skid_r.data),
    .skid_keep (skid_r.keep),
    .skid_last (skid_r.last),
    .skid_user (skid_r.user)
);
