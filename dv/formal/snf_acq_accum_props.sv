// Accumulator bank ownership

module snf_acq_accum_props
  import snf_pkg::*;
#(
    localparam int BANKS = 8
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_flush,
    input logic                i_valid,
    input logic [OFFSET_W-1:0] i_offset,
    input logic [   BANKS-1:0] bank_en,
    input logic [   BANKS-1:0] bank_we,
    input logic [   BANKS-1:0] bank_read,
    input logic [   BANKS-1:0] bank_write
);

`ifdef FORMAL
  // Start in reset
  logic init = 1'b1;

  always_ff @(posedge i_clk) init <= 1'b0;

  always_comb if (init) assume (!i_rst_n);

  // Offsets as snf_acq steps them: from 0 after reset or flush, up by one,
  // back to 0 after a window, which is a multiple of 8. Steps may come in any
  // cycles, which covers the skipped and repeated samples of the code-rate slip.
  logic                started_r;
  logic [OFFSET_W-1:0] last_r;
  logic [OFFSET_W-1:0] next;

  assign next = last_r + OFFSET_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      started_r <= 1'b0;
    end else if (i_valid) begin
      started_r <= 1'b1;
      last_r    <= i_offset;
    end
  end

  f_offset_first :
  assume property (@(posedge i_clk) !(i_valid && !started_r && i_offset != '0));

  f_offset_step :
  assume property (@(posedge i_clk) !(i_valid && started_r && i_offset != next &&
      !(i_offset == '0 && next[2:0] == '0)));

  // At most one access per bank per cycle, and the port carries exactly it
  f_one_access :
  assert property (@(posedge i_clk) !(i_rst_n && (bank_write & bank_read) != '0));

  f_port_access :
  assert property (@(posedge i_clk) !(i_rst_n &&
      (bank_en != (bank_write | bank_read) || bank_we != bank_write)));
`else
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_write & bank_read) == '0)
  else $error("snf_acq_accum_props: read and write in one bank, %b and %b", bank_read, bank_write);

  a_port_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bank_en == (bank_write | bank_read) && bank_we == bank_write)
  else $error("snf_acq_accum_props: bank port enables %b, writes %b", bank_en, bank_we);
`endif

endmodule

bind snf_acq_accum snf_acq_accum_props u_props (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_flush   (i_flush),
    .i_valid   (i_valid),
    .i_offset  (i_offset),
    .bank_en   (bank_en),
    .bank_we   (bank_we),
    .bank_read (read ? BANKS'(1) << read_bank : '0),
    .bank_write(release_write ? BANKS'(1) << write_bank : '0)
);
