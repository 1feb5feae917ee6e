// Output data path properties

module snf_out_data_props
  import snf_pkg::*;
#(
    localparam int ADDR_W = $clog2(FIFO_DEPTH),
    localparam int PTR_W  = ADDR_W + 1
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [AXIS_W-1:0] o_tdata,
    input logic [KEEP_W-1:0] o_tkeep,
    input logic              o_tlast,
    input logic              o_tuser,
    input logic              o_tvalid,
    input logic              i_tready,
    // Frames and data values placed in the FIFO
    input logic              frame_open,
    input logic              deliver,
    input logic [SOFT_W-1:0] soft0,
    input logic [SOFT_W-1:0] soft1,
    // Burst framing, for the input rules
    input logic              reserved,
    input logic [       2:0] report_count,
    input logic              open_valid,
    input logic              soft_valid,
    input logic              soft_pair,
    input logic              report_valid,
    input logic [AXIS_W-1:0] report_data,
    input logic              report_last,
    input logic              data_done,
    input logic              pos_odd
);

  localparam int BYTE_W = 8;
  localparam int BYTE_SEQ_W = ADDR_W + 5;
  localparam int INDEX_W = $clog2(KEEP_W);
  localparam int FRAME_W = ADDR_W + 1;

  // Data bytes held inside the block at most: the FIFO, the word in flight
  // and the two words of the stream buffer
  localparam int BYTES_HELD = KEEP_W * (FIFO_DEPTH + 3);

  // Count frames in and out, a frame being a burst with room or a summary
  logic [FRAME_W-1:0] in_frames_r;
  logic [FRAME_W-1:0] out_frames_r;
  logic               frame_out;

  assign frame_out = o_tvalid && i_tready && o_tlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frames_r  <= '0;
      out_frames_r <= '0;
    end else begin
      in_frames_r  <= in_frames_r + FRAME_W'(frame_open);
      out_frames_r <= out_frames_r + FRAME_W'(frame_out);
    end
  end

  // Count data bytes in and out
  logic [BYTE_SEQ_W-1:0] in_bytes_r;
  logic [BYTE_SEQ_W-1:0] out_bytes_r;
  logic [BYTE_SEQ_W-1:0] in_step;
  logic [BYTE_SEQ_W-1:0] out_step;
  logic                  data_out;

  assign data_out = o_tvalid && i_tready && !o_tuser;
  assign in_step  = deliver ? (soft_pair ? BYTE_SEQ_W'(2) : BYTE_SEQ_W'(1)) : '0;

  always_comb begin
    out_step = '0;
    for (int k = 0; k < KEEP_W; k++) out_step += BYTE_SEQ_W'(o_tkeep[k]);
    if (!data_out) out_step = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_bytes_r  <= '0;
      out_bytes_r <= '0;
    end else begin
      in_bytes_r  <= in_bytes_r + in_step;
      out_bytes_r <= out_bytes_r + out_step;
    end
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

  // Follow one data byte chosen by the solver from symbol to stream
  logic                  pick;
  logic                  pick_second;
  logic                  choose;
  logic                  tracking_r;
  logic [BYTE_SEQ_W-1:0] track_seq_r;
  logic [   FRAME_W-1:0] track_frame_r;
  logic [    BYTE_W-1:0] track_byte_r;
  logic [BYTE_SEQ_W-1:0] track_ahead;
  logic                  track_out;
  logic [   INDEX_W-1:0] track_index;
  logic [    BYTE_W-1:0] track_seen;

  assign choose      = pick && !tracking_r;
  assign track_ahead = track_seq_r - out_bytes_r;
  assign track_out   = tracking_r && data_out && (track_ahead < out_step);
  assign track_index = track_ahead[INDEX_W-1:0];
  assign track_seen  = o_tdata[BYTE_W*track_index+:BYTE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
    end else begin
      if (track_out) tracking_r <= 1'b0;
      if (deliver && choose) begin
        tracking_r    <= 1'b1;
        track_frame_r <= in_frames_r - FRAME_W'(1);
        if (soft_pair && pick_second) begin
          track_seq_r  <= in_bytes_r + BYTE_SEQ_W'(1);
          track_byte_r <= BYTE_W'($signed(soft1));
        end else begin
          track_seq_r  <= in_bytes_r;
          track_byte_r <= BYTE_W'($signed(soft0));
        end
      end
    end
  end

  // Marked data: the unit only moves data values and report words, so every
  // value but the chosen one is 0, the chosen one is not, and reports are 0
  f_marked_report :
  assume property (@(posedge i_clk) !(report_valid && report_data != '0));

  f_marked_other :
  assume property (@(posedge i_clk) !(soft_valid && !choose && (soft0 != '0 || soft1 != '0)));

  f_marked_first :
  assume property (@(posedge i_clk) !(soft_valid && choose && !(soft_pair && pick_second) &&
      (soft0 == '0 || soft1 != '0)));

  f_marked_second :
  assume property (@(posedge i_clk) !(soft_valid && choose && soft_pair && pick_second &&
      (soft0 != '0 || soft1 == '0)));

  // Nothing lost or duplicated: the byte leaves once, in its place, unchanged
  f_bytes_held :
  assert property (@(posedge i_clk) !(i_rst_n &&
      32'(BYTE_SEQ_W'(in_bytes_r - out_bytes_r)) > BYTES_HELD));

  f_track_pending :
  assert property (@(posedge i_clk) !(i_rst_n && tracking_r &&
      32'(track_ahead) >= 32'(BYTE_SEQ_W'(in_bytes_r - out_bytes_r))));

  f_track_value :
  assert property (@(posedge i_clk) !(i_rst_n && track_out && track_seen != track_byte_r));

  f_track_frame :
  assert property (@(posedge i_clk) !(i_rst_n && tracking_r && !track_out && frame_out &&
      out_frames_r == track_frame_r));
`else
  // Reference queue of the data bytes placed in the FIFO, with their frames
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [BYTE_W-1:0]  value;
  } placed_t;

  placed_t expected[$];
  placed_t front;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected.delete();
    end else begin
      for (int k = 0; k < KEEP_W; k++) begin
        if (data_out && o_tkeep[k]) begin
          if (expected.size() == 0) begin
            $error("snf_out_data_props: data byte %0d sent but never delivered", k);
          end else begin
            front = expected.pop_front();
            if (o_tdata[BYTE_W*k+:BYTE_W] != front.value) begin
              $error("snf_out_data_props: data byte %0d sent out of order or changed", k);
            end
          end
        end
      end
      if (frame_out && expected.size() != 0 && expected[0].frame == out_frames_r) begin
        $error("snf_out_data_props: frame %0d ended with %0d of its data bytes unsent",
               out_frames_r, expected.size());
      end
      if (deliver) begin
        expected.push_back('{frame: in_frames_r - FRAME_W'(1), value: BYTE_W'($signed(soft0))});
        if (soft_pair) begin
          expected.push_back('{frame: in_frames_r - FRAME_W'(1), value: BYTE_W'($signed(soft1))});
        end
      end
    end
  end

  a_bytes_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expected.size() <= BYTES_HELD)
  else $error("snf_out_data_props: %0d data bytes held", expected.size());

  a_bytes_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      BYTE_SEQ_W'(in_bytes_r - out_bytes_r) == BYTE_SEQ_W'(expected.size()))
  else $error("snf_out_data_props: byte counts out of step with the queue");
`endif

endmodule

bind snf_out snf_out_data_props u_data_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_tdata     (o_tdata),
    .o_tkeep     (o_tkeep),
    .o_tlast     (o_tlast),
    .o_tuser     (o_tuser),
    .o_tvalid    (o_tvalid),
    .i_tready    (i_tready),
    .frame_open  (u_write.reserve || u_write.summary_commit),
    .deliver     (u_write.deliver),
    .soft0       (i_soft.soft0),
    .soft1       (i_soft.soft1),
    .reserved    (o_status.reserved),
    .report_count(u_write.report_count_r),
    .open_valid  (i_open.valid),
    .soft_valid  (i_soft.valid),
    .soft_pair   (i_soft.pair),
    .report_valid(i_report.valid),
    .report_data (i_report.data),
    .report_last (i_report.last),
    .data_done   (u_write.data_done_r),
    .pos_odd     (u_write.pos_r[0])
);
