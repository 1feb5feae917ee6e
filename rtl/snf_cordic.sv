// Sunfish-DSSS vectoring CORDIC

module snf_cordic
  import snf_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_valid,
    input logic signed [CORDIC_W-1:0] i_re,
    input logic signed [CORDIC_W-1:0] i_im,
    input logic        [   TAG_W-1:0] i_tag,

    output logic                o_valid,
    output logic [CORDIC_W-1:0] o_mag,
    output logic [ ANGLE_W-1:0] o_phase,
    output logic [   TAG_W-1:0] o_tag
);

  localparam int STAGES = 12;
  localparam int XY_W = CORDIC_W + 2;
  localparam int Z_W = 16;
  localparam int LATENCY = STAGES + 2;
  localparam logic [Z_W-1:0] HALF_TURN = 16'h8000;
  localparam logic [Z_W-1:0] PHASE_ROUND = 16'd8;

  // Arctangent table, 65536 = 2 pi
  localparam logic [Z_W-1:0] ATAN[STAGES] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5
  };

  logic signed [XY_W-1:0] x_r[STAGES+1];
  logic signed [XY_W-1:0] y_r[STAGES+1];
  logic [Z_W-1:0] z_r[STAGES+1];
  logic [TAG_W-1:0] tag_r[STAGES+1];
  logic [STAGES:0] valid_r;

  // Fold the left half-plane
  always_ff @(posedge i_clk) begin
    if (i_re < 0) begin
      x_r[0] <= -XY_W'(i_re);
      y_r[0] <= -XY_W'(i_im);
      z_r[0] <= HALF_TURN;
    end else begin
      x_r[0] <= XY_W'(i_re);
      y_r[0] <= XY_W'(i_im);
      z_r[0] <= '0;
    end
    tag_r[0] <= i_tag;
  end

  // Rotate towards the positive real axis
  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (y_r[i] >= 0) begin
        x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] + ATAN[i];
      end else begin
        x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] - ATAN[i];
      end
      tag_r[i+1] <= tag_r[i];
    end
  end

  // Scale and round the result
  logic [XY_W-1:0] half_x;
  // The low four bits of the rounded angle are dropped by design.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ Z_W-1:0] rounded_z;
  /* verilator lint_on UNUSEDSIGNAL */

  assign half_x = XY_W'(x_r[STAGES] >>> 1);
  assign rounded_z = z_r[STAGES] + PHASE_ROUND;

  always_ff @(posedge i_clk) begin
    o_mag   <= (half_x > XY_W'(16'hFFFF)) ? 16'hFFFF : half_x[CORDIC_W-1:0];
    o_phase <= rounded_z[Z_W-1:Z_W-ANGLE_W];
    o_tag   <= tag_r[STAGES];
  end

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      o_valid <= 1'b0;
    end else begin
      valid_r <= {valid_r[STAGES-1:0], i_valid};
      o_valid <= valid_r[STAGES];
    end
  end

`ifndef SYNTHESIS
  // Count results in flight two ways
  int in_flight;
  int occupancy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_flight <= 0;
    else in_flight <= in_flight + int'(i_valid) - int'(o_valid);
  end

  always_comb begin
    occupancy = int'(o_valid);
    for (int i = 0; i <= STAGES; i++) occupancy += int'(valid_r[i]);
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid)
  else $error("snf_cordic: result not out %0d cycles after the input", LATENCY);

  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_flight == occupancy && in_flight <= LATENCY)
  else $error("snf_cordic: %0d accepted, %0d in the pipeline", in_flight, occupancy);

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("snf_cordic: o_valid unknown");

  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_mag, o_phase}
  ))
  else $error("snf_cordic: unknown result");
`endif

endmodule
