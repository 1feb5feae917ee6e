// Base-2 logarithm by leading one and fraction table

module snf_burst_log2 #(
    parameter  int IN_W   = 48,
    localparam int EXP_W  = $clog2(IN_W),
    localparam int FRAC_W = 8,
    localparam int OUT_W  = EXP_W + FRAC_W
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [ IN_W-1:0] i_value,
    output logic             o_valid,
    output logic [OUT_W-1:0] o_log
);

  localparam int TABLE_SIZE = 1 << FRAC_W;
  localparam int FIXED_ONE = 30;
  localparam int EXTRA_BITS = 8;

  // Build round(256 * log2(1 + m / 256)) by repeated squaring in Q30
  function automatic logic [TABLE_SIZE*FRAC_W-1:0] build_table();
    logic            [TABLE_SIZE*FRAC_W-1:0] table_bits;
    longint unsigned                         x;
    longint unsigned                         fraction;
    table_bits = '0;
    for (int m = 0; m < TABLE_SIZE; m++) begin
      x = (longint'(TABLE_SIZE) + longint'(m)) << (FIXED_ONE - FRAC_W);
      fraction = 0;
      for (int b = 0; b < FRAC_W + EXTRA_BITS; b++) begin
        x = (x * x) >> FIXED_ONE;
        fraction = fraction << 1;
        if (x >= (64'd1 << (FIXED_ONE + 1))) begin
          fraction = fraction | 1;
          x = x >> 1;
        end
      end
      fraction = (fraction + (64'd1 << (EXTRA_BITS - 1))) >> EXTRA_BITS;
      table_bits[m*FRAC_W+:FRAC_W] = FRAC_W'(fraction);
    end
    return table_bits;
  endfunction

  localparam logic [TABLE_SIZE*FRAC_W-1:0] FRACTION_TABLE = build_table();

  logic              valid_1_r;
  logic              zero_1_r;
  logic [ EXP_W-1:0] exponent_1_r;
  logic [  IN_W-1:0] value_1_r;
  logic              valid_2_r;
  logic              zero_2_r;
  logic [ EXP_W-1:0] exponent_2_r;
  logic [FRAC_W-1:0] mantissa_2_r;
  logic              valid_3_r;
  logic [ OUT_W-1:0] log_3_r;
  logic [ EXP_W-1:0] leading;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  IN_W-1:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */

  // Find the leading one
  always_comb begin
    leading = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (i_value[b]) leading = EXP_W'(b);
    end
  end

  // Take the eight bits under the leading one
  always_comb begin
    if (exponent_1_r >= EXP_W'(FRAC_W)) begin
      normalized = value_1_r >> (exponent_1_r - EXP_W'(FRAC_W));
    end else begin
      normalized = value_1_r << (EXP_W'(FRAC_W) - exponent_1_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
      valid_3_r <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
      valid_3_r <= valid_2_r;
    end
    zero_1_r     <= (i_value == '0);
    exponent_1_r <= leading;
    value_1_r    <= i_value;
    zero_2_r     <= zero_1_r;
    exponent_2_r <= exponent_1_r;
    mantissa_2_r <= normalized[FRAC_W-1:0];
    log_3_r      <= zero_2_r ? '0 : {exponent_2_r, FRACTION_TABLE[mantissa_2_r*FRAC_W+:FRAC_W]};
  end

  assign o_valid = valid_3_r;
  assign o_log   = log_3_r;

endmodule
