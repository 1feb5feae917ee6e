// Output burst descriptor FIFO

module snf_out_desc #(
    parameter  int DEPTH   = 205,
    parameter  int WIDTH   = 14,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write side
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,

    // Head, registered
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,

    // Entries held, head included
    output logic [COUNT_W-1:0] o_count
);

  localparam int ARRAY_DEPTH = DEPTH - 1;
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(ARRAY_DEPTH - 1);

  logic [  WIDTH-1:0] array_r      [ARRAY_DEPTH];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic               head_valid_r;
  logic [  WIDTH-1:0] head_r;

  logic               pop;
  logic               to_head;
  logic               to_array;
  logic               from_array;
  logic [COUNT_W-1:0] stored_step;
  logic [COUNT_W-1:0] stored_nxt;

  assign pop = i_pop && head_valid_r;

  // Route the push and the refill
  assign to_head = i_push && (!head_valid_r || pop) && (stored_r == '0);
  assign to_array = i_push && !to_head;
  assign from_array = pop && (stored_r != '0);

  always_comb begin
    unique case ({
      to_array, from_array
    })
      2'b10:   stored_step = COUNT_W'(1);
      2'b01:   stored_step = '1;
      default: stored_step = '0;
    endcase
  end

  assign stored_nxt = stored_r + stored_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      stored_r     <= '0;
      head_valid_r <= 1'b0;
      head_r       <= '0;
    end else begin
      stored_r <= stored_nxt;

      if (to_array) wr_ptr_r <= (wr_ptr_r == LAST_SLOT) ? '0 : wr_ptr_r + 1'b1;
      if (from_array) rd_ptr_r <= (rd_ptr_r == LAST_SLOT) ? '0 : rd_ptr_r + 1'b1;

      if (to_head) begin
        head_valid_r <= 1'b1;
        head_r       <= i_data;
      end else if (from_array) begin
        head_valid_r <= 1'b1;
        head_r       <= array_r[rd_ptr_r];
      end else if (pop) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  // Storage, no reset
  always_ff @(posedge i_clk) begin
    if (to_array) array_r[wr_ptr_r] <= i_data;
  end

  assign o_valid = head_valid_r;
  assign o_data  = head_r;
  assign o_count = stored_r + COUNT_W'(head_valid_r);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push && !from_array |-> stored_r < COUNT_W'(ARRAY_DEPTH))
  else $error("snf_out_desc: push into a full descriptor FIFO");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> head_valid_r)
  else $error("snf_out_desc: pop of an empty descriptor FIFO");

  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r != '0 |-> head_valid_r)
  else $error("snf_out_desc: entries stored behind an empty head");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_valid, o_count}
  ) && (!o_valid || !$isunknown(
      o_data
  )))
  else $error("snf_out_desc: X on the head");
`endif

endmodule
