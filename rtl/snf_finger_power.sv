// Finger dump power per chip

module snf_finger_power
  import snf_pkg::*;
#(
    parameter int CHIP_POWER_W = 24
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    input  logic                           i_valid,
    input  logic signed [      DUMP_W-1:0] i_re,
    input  logic signed [      DUMP_W-1:0] i_im,
    input  logic        [        SF_W-1:0] i_chips,
    output logic                           o_valid,
    output logic        [CHIP_POWER_W-1:0] o_power
);

  localparam int STAGES = 7;
  localparam int NORM_W = 16;
  localparam int SHIFT_W = 5;
  localparam int POS_W = 5;
  localparam int INDEX_W2 = 7;
  localparam int RECIP_W = 16;
  localparam int SQUARE_W = 2 * NORM_W;
  localparam int EXP_W = 7;
  localparam int PROD_W = 32;
  localparam int EXP_OFFSET = 29;

  // 1 / (1 + i/128) in units of 2^-15, rounded
  typedef logic [RECIP_W-1:0] recip_table_t[2**INDEX_W2];

  function automatic recip_table_t recip_table();
    recip_table_t table_out;
    for (int i = 0; i < 2 ** INDEX_W2; i++) begin
      longint divisor = longint'(i) + 128;
      table_out[i] = RECIP_W'(((longint'(1) << 23) + divisor) / (2 * divisor));
    end
    return table_out;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  logic valid_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else if (i_clear) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      for (int s = 1; s < STAGES; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  // Capture the dump
  logic signed [DUMP_W-1:0] re_r;
  logic signed [DUMP_W-1:0] im_r;
  logic        [DUMP_W-2:0] changes_r;
  logic        [  SF_W-1:0] chips_r;

  always_ff @(posedge i_clk) begin
    re_r <= i_re;
    im_r <= i_im;
    changes_r <= (i_re[DUMP_W-2:0] ^ i_re[DUMP_W-1:1]) | (i_im[DUMP_W-2:0] ^ i_im[DUMP_W-1:1]);
    chips_r <= i_chips;
  end

  // Find the leading bits of the dump and the chip count
  logic        [SHIFT_W-1:0] shift;
  logic        [  POS_W-1:0] chips_lead;
  logic        [SHIFT_W-1:0] shift_r;
  logic        [  POS_W-1:0] chips_lead_r;
  logic signed [ DUMP_W-1:0] re2_r;
  logic signed [ DUMP_W-1:0] im2_r;
  logic        [   SF_W-1:0] chips2_r;

  always_comb begin
    shift = '0;
    for (int b = 0; b < DUMP_W - 1; b++) begin
      if (changes_r[b]) shift = SHIFT_W'(b + 1);
    end
    chips_lead = '0;
    for (int b = 0; b < SF_W; b++) begin
      if (chips_r[b]) chips_lead = POS_W'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    shift_r      <= shift;
    chips_lead_r <= chips_lead;
    re2_r        <= re_r;
    im2_r        <= im_r;
    chips2_r     <= chips_r;
  end

  // Normalize the dump to 16 bits and the chip count to its mantissa
  localparam int WIDE_W = DUMP_W + NORM_W - 1;

  // Only the seven bits under the leading one index the table
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    SF_W-1:0] chips_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [  NORM_W-1:0] norm_re_r;
  logic signed [  NORM_W-1:0] norm_im_r;
  logic        [INDEX_W2-1:0] index_r;
  logic signed [   EXP_W-1:0] exponent_r;

  assign chips_norm = chips2_r << (POS_W'(SF_W - 1) - chips_lead_r);

  always_ff @(posedge i_clk) begin
    norm_re_r  <= NORM_W'((WIDE_W'(re2_r) <<< (NORM_W - 1)) >>> shift_r);
    norm_im_r  <= NORM_W'((WIDE_W'(im2_r) <<< (NORM_W - 1)) >>> shift_r);
    index_r    <= chips_norm[SF_W-2-:INDEX_W2];
    exponent_r <= EXP_W'(chips_lead_r) - (EXP_W'(shift_r) <<< 1) + EXP_W'(EXP_OFFSET);
  end

  // Square and look up 1/n
  logic        [SQUARE_W-1:0] square_re_r;
  logic        [SQUARE_W-1:0] square_im_r;
  logic        [ RECIP_W-1:0] recip_r;
  logic signed [   EXP_W-1:0] exponent2_r;

  always_ff @(posedge i_clk) begin
    square_re_r <= SQUARE_W'(norm_re_r * norm_re_r);
    square_im_r <= SQUARE_W'(norm_im_r * norm_im_r);
    recip_r     <= RECIP[index_r];
    exponent2_r <= exponent_r;
  end

  // The low half of the power is dropped before the 16x16 multiply
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [SQUARE_W-1:0] power_sum_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ RECIP_W-1:0] recip2_r;
  logic signed [   EXP_W-1:0] exponent3_r;

  always_ff @(posedge i_clk) begin
    power_sum_r <= square_re_r + square_im_r;
    recip2_r    <= recip_r;
    exponent3_r <= exponent2_r;
  end

  // Scale by 1/n
  logic        [PROD_W-1:0] product_r;
  logic signed [ EXP_W-1:0] exponent4_r;

  always_ff @(posedge i_clk) begin
    product_r   <= PROD_W'(power_sum_r[SQUARE_W-1-:NORM_W]) * PROD_W'(recip2_r);
    exponent4_r <= exponent3_r;
  end

  // Shift to squared sample units and saturate
  logic [      PROD_W-1:0] power_wide;
  logic                    power_high;
  logic [CHIP_POWER_W-1:0] power_r;

  // A nonzero product is at least 2^26, so any left shift saturates and needs no shifter
  assign power_wide = product_r >> exponent4_r[EXP_W-2:0];
  assign power_high = (exponent4_r < 0) ? (product_r != '0) : (power_wide >= PROD_W'(1 << CHIP_POWER_W));

  always_ff @(posedge i_clk) begin
    power_r <= power_high ? {CHIP_POWER_W{1'b1}} : power_wide[CHIP_POWER_W-1:0];
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_power = power_r;

`ifndef SYNTHESIS
  default disable iff (!i_rst_n);

  // Normalized magnitude keeps a nonzero product at 2^26 or more
  a_product_floor :
  assert property (@(posedge i_clk) valid_r[STAGES-2] && product_r != '0 |->
      product_r >= PROD_W'(1 << (CHIP_POWER_W + 2)));

  a_known_valid :
  assert property (@(posedge i_clk) !$isunknown(o_valid));
`endif

endmodule
