// Sunfish-DSSS symbol integral scaling

module snf_symbol_norm
  import snf_pkg::*;
#(
    parameter int IN_W = 30
) (
    input  logic signed [    IN_W-1:0] i_value,
    input  logic signed [         5:0] i_shift,
    output logic signed [CORDIC_W-1:0] o_value
);

  localparam logic signed [IN_W-1:0] LIMIT = IN_W'(32767);

  logic signed [IN_W-1:0] shifted;

  // Shift left for a negative amount, then clamp symmetrically
  always_comb begin
    if (i_shift < 0) shifted = i_value <<< (-i_shift);
    else shifted = i_value >>> i_shift;
    if (shifted > LIMIT) o_value = CORDIC_W'(LIMIT);
    else if (shifted < -LIMIT) o_value = -CORDIC_W'(LIMIT);
    else o_value = shifted[CORDIC_W-1:0];
  end

endmodule
