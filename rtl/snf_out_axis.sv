// Output stream buffer

module snf_out_axis
  import snf_pkg::*;
#(
    localparam int COUNT_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Word from the read stage
    input logic              i_valid,
    input logic [AXIS_W-1:0] i_data,
    input logic [KEEP_W-1:0] i_keep,
    input logic              i_last,
    input logic              i_user,

    // Occupancy and handshake
    output logic [COUNT_W-1:0] o_count,
    output logic               o_pop,

    // AXI4-Stream master
    output logic [AXIS_W-1:0] o_tdata,
    output logic [KEEP_W-1:0] o_tkeep,
    output logic              o_tlast,
    output logic              o_tuser,
    output logic              o_tvalid,
    input  logic              i_tready
);

  typedef struct packed {
    logic              valid;
    logic [AXIS_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              user;
  } entry_t;

  entry_t incoming;
  entry_t head_r;
  entry_t head_nxt;
  entry_t skid_r;
  entry_t skid_nxt;
  logic   pop;

  assign incoming.valid = i_valid;
  assign incoming.data = i_data;
  assign incoming.keep = i_keep;
  assign incoming.last = i_last;
  assign incoming.user = i_user;

  assign pop = head_r.valid && i_tready;

  // Refill the head from the skid first
  always_comb begin
    head_nxt = head_r;
    skid_nxt = skid_r;
    if (!head_r.valid || pop) begin
      if (skid_r.valid) begin
        head_nxt = skid_r;
        skid_nxt = i_valid ? incoming : '0;
      end else begin
        head_nxt = i_valid ? incoming : '0;
      end
    end else if (i_valid) begin
      skid_nxt = incoming;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      skid_r <= '0;
    end else begin
      head_r <= head_nxt;
      skid_r <= skid_nxt;
    end
  end

  assign o_count  = COUNT_W'(head_r.valid) + COUNT_W'(skid_r.valid);
  assign o_pop    = pop;
  assign o_tdata  = head_r.data;
  assign o_tkeep  = head_r.keep;
  assign o_tlast  = head_r.last;
  assign o_tuser  = head_r.user;
  assign o_tvalid = head_r.valid;

`ifndef SYNTHESIS
  // Stream rules
  a_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tkeep
  ) && $stable(
      o_tlast
  ) && $stable(
      o_tuser
  ))
  else $error("snf_out_axis: stream word changed under backpressure");

  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_tvalid && o_tdata == '0 && o_tkeep == '0)
  else $error("snf_out_axis: stream not idle after reset");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_tvalid, o_tdata, o_tkeep, o_tlast, o_tuser}
  ))
  else $error("snf_out_axis: X on the stream");

  // Buffer capacity
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && head_r.valid && !pop |-> !skid_r.valid)
  else $error("snf_out_axis: word arrived with both entries full");

  a_skid_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_r.valid |-> head_r.valid)
  else $error("snf_out_axis: skid entry without a head entry");
`endif

endmodule
