// Frontend carrier NCO

module snf_frontend_nco
  import snf_pkg::*;
#(
    parameter int TRIG_W = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic        [FREQ_W-1:0] i_freq,
    output logic signed [TRIG_W-1:0] o_cos,
    output logic signed [TRIG_W-1:0] o_sin
);

  localparam int STEP_W = 10;
  localparam int TOP_W = STEP_W + 1;
  localparam int ADDR_W = STEP_W - 1;
  localparam int QUARTER = 2 ** (STEP_W - 2);
  localparam int MAG_W = TRIG_W - 1;

  logic        [PHASE_W-1:0] phase_r;
  logic        [  TOP_W-1:0] top_r;
  logic        [ STEP_W-1:0] index_r;
  logic        [        1:0] quadrant;
  logic        [ ADDR_W-1:0] offset;
  logic        [ ADDR_W-1:0] mirror;
  logic        [ ADDR_W-1:0] addr_sin_r;
  logic        [ ADDR_W-1:0] addr_cos_r;
  logic                      neg_sin_r;
  logic                      neg_cos_r;
  logic        [  MAG_W-1:0] mag_sin;
  logic        [  MAG_W-1:0] mag_cos;
  logic        [  MAG_W-1:0] mag_sin_r;
  logic        [  MAG_W-1:0] mag_cos_r;
  logic                      neg_sin_rom_r;
  logic                      neg_cos_rom_r;
  logic signed [ TRIG_W-1:0] sin_r;
  logic signed [ TRIG_W-1:0] cos_r;

  // Advance the phase once per sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (i_valid) begin
      phase_r <= phase_r + i_freq;
    end
  end

  always_ff @(posedge i_clk) begin
    top_r <= phase_r[PHASE_W-1-:TOP_W];
  end

  // Round the phase to 1024 steps per turn
  always_ff @(posedge i_clk) begin
    index_r <= top_r[TOP_W-1:1] + STEP_W'(top_r[0]);
  end

  // Fold into the first quadrant
  assign quadrant = index_r[STEP_W-1-:2];
  assign offset   = ADDR_W'(index_r[STEP_W-3:0]);
  assign mirror   = ADDR_W'(QUARTER) - offset;

  always_ff @(posedge i_clk) begin
    addr_sin_r <= quadrant[0] ? mirror : offset;
    addr_cos_r <= quadrant[0] ? offset : mirror;
    neg_sin_r  <= quadrant[1];
    neg_cos_r  <= quadrant[1] ^ quadrant[0];
  end

  // Read the table
  snf_frontend_sincos u_table_sin (
      .i_addr (addr_sin_r),
      .o_value(mag_sin)
  );

  snf_frontend_sincos u_table_cos (
      .i_addr (addr_cos_r),
      .o_value(mag_cos)
  );

  always_ff @(posedge i_clk) begin
    mag_sin_r     <= mag_sin;
    mag_cos_r     <= mag_cos;
    neg_sin_rom_r <= neg_sin_r;
    neg_cos_rom_r <= neg_cos_r;
  end

  // Apply the quadrant signs
  always_ff @(posedge i_clk) begin
    sin_r <= neg_sin_rom_r ? -signed'({1'b0, mag_sin_r}) : signed'({1'b0, mag_sin_r});
    cos_r <= neg_cos_rom_r ? -signed'({1'b0, mag_cos_r}) : signed'({1'b0, mag_cos_r});
  end

  assign o_sin = sin_r;
  assign o_cos = cos_r;

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    addr_sin_r <= ADDR_W'(QUARTER) && addr_cos_r <= ADDR_W'(QUARTER));
`endif

endmodule
