// Cubic Farrow interpolator

module snf_farrow
  import snf_pkg::*;
#(
    parameter int MU_W = 5
) (
    input  logic               i_clk,
    // Reset and valid only qualify the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               i_rst_n,
    input  logic               i_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sample_t            i_xm1,
    input  sample_t            i_x0,
    input  sample_t            i_x1,
    input  sample_t            i_x2,
    input  logic    [MU_W-1:0] i_mu,
    output sample_t            o_y
);

  localparam int RAILS = 2;
  localparam int T_W = 16;
  localparam int C2_W = 15;
  localparam int C3P_W = 31;
  localparam int Q_W = 22;
  localparam int S3_W = 23;
  localparam int M_W = 29;
  localparam int Y_W = 24;
  localparam int FRAC = 8;
  localparam int MU_FRAC = MU_W;

  // 2^17 / 6 rounded down, so c3 = T * INV6 / 2^17 = T / 6 * (1 - 2^-16)
  localparam logic signed [16:0] INV6 = 17'sd21845;
  localparam logic signed [Y_W-1:0] Y_MAX = Y_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [Y_W-1:0] Y_MIN = -Y_W'(1 << (SAMPLE_W - 1));

  logic signed [SAMPLE_W-1:0] in_xm1[RAILS];
  logic signed [SAMPLE_W-1:0] in_x0 [RAILS];
  logic signed [SAMPLE_W-1:0] in_x1 [RAILS];
  logic signed [SAMPLE_W-1:0] in_x2 [RAILS];

  assign in_xm1[0] = i_xm1.re;
  assign in_xm1[1] = i_xm1.im;
  assign in_x0[0]  = i_x0.re;
  assign in_x0[1]  = i_x0.im;
  assign in_x1[0]  = i_x1.re;
  assign in_x1[1]  = i_x1.im;
  assign in_x2[0]  = i_x2.re;
  assign in_x2[1]  = i_x2.im;

  // Delay mu to each Horner product
  logic [MU_W-1:0] mu_r[8];

  always_ff @(posedge i_clk) begin
    mu_r[0] <= i_mu;
    for (int s = 1; s < 8; s++) begin
      mu_r[s] <= mu_r[s-1];
    end
  end

  logic signed [MU_W:0] mu_m1;
  logic signed [MU_W:0] mu_m2;
  logic signed [MU_W:0] mu_m3;

  assign mu_m1 = signed'({1'b0, mu_r[3]});
  assign mu_m2 = signed'({1'b0, mu_r[5]});
  assign mu_m3 = signed'({1'b0, mu_r[7]});

  logic signed [Y_W-1:0] y_round[RAILS];

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
    logic signed [SAMPLE_W-1:0] xm1_r;
    logic signed [SAMPLE_W-1:0] x0_r;
    logic signed [SAMPLE_W-1:0] x1_r;
    logic signed [SAMPLE_W-1:0] x2_r;

    logic signed [  SAMPLE_W:0] outer_r;
    logic signed [  SAMPLE_W:0] inner_r;
    logic signed [  SAMPLE_W:0] pair_r;
    logic signed [  SAMPLE_W:0] slope_r;

    logic signed [     T_W-1:0] cubic_t_r;
    logic signed [    C2_W-1:0] c2_r;
    logic signed [   C3P_W-1:0] c3_prod_r;
    logic signed [     Q_W-1:0] c3;
    logic signed [     Q_W-1:0] c1_r;
    logic signed [     M_W-1:0] m1_r;
    logic signed [     Q_W-1:0] s2_r;
    logic signed [     M_W-1:0] m2_r;
    logic signed [    S3_W-1:0] s3_r;
    logic signed [     M_W-1:0] m3_r;
    logic signed [     Y_W-1:0] y_r;

    logic signed [  SAMPLE_W:0] slope_d   [2];
    logic signed [    C2_W-1:0] c2_d      [2];
    logic signed [     Q_W-1:0] c1_d      [2];
    logic signed [SAMPLE_W-1:0] x0_d      [8];

    // Capture inputs
    always_ff @(posedge i_clk) begin
      xm1_r <= in_xm1[rail];
      x0_r  <= in_x0[rail];
      x1_r  <= in_x1[rail];
      x2_r  <= in_x2[rail];
    end

    // Form first differences
    always_ff @(posedge i_clk) begin
      outer_r <= (SAMPLE_W + 1)'(x2_r) - (SAMPLE_W + 1)'(xm1_r);
      inner_r <= (SAMPLE_W + 1)'(x0_r) - (SAMPLE_W + 1)'(x1_r);
      pair_r  <= (SAMPLE_W + 1)'(xm1_r) + (SAMPLE_W + 1)'(x1_r);
      slope_r <= (SAMPLE_W + 1)'(x1_r) - (SAMPLE_W + 1)'(xm1_r);
    end

    // Form 6*c3 and 2*c2
    always_ff @(posedge i_clk) begin
      cubic_t_r <= T_W'(outer_r) + T_W'(inner_r) + (T_W'(inner_r) <<< 1);
      c2_r      <= C2_W'(pair_r) - (C2_W'(x0_d[0]) <<< 1);
    end

    // Scale c3 by one sixth
    always_ff @(posedge i_clk) begin
      c3_prod_r <= C3P_W'(cubic_t_r) * C3P_W'(INV6);
    end

    assign c3 = Q_W'(c3_prod_r >>> 9);

    // Form c1 and the first Horner product
    always_ff @(posedge i_clk) begin
      c1_r <= (Q_W'(slope_d[1]) <<< (FRAC - 1)) - c3;
      m1_r <= M_W'(c3) * M_W'(mu_m1);
    end

    // Horner step 2
    always_ff @(posedge i_clk) begin
      s2_r <= (Q_W'(c2_d[1]) <<< (FRAC - 1)) + Q_W'(m1_r >>> MU_FRAC);
    end

    always_ff @(posedge i_clk) begin
      m2_r <= M_W'(s2_r) * M_W'(mu_m2);
    end

    // Horner step 3
    always_ff @(posedge i_clk) begin
      s3_r <= S3_W'(c1_d[1]) + S3_W'(m2_r >>> MU_FRAC);
    end

    always_ff @(posedge i_clk) begin
      m3_r <= M_W'(s3_r) * M_W'(mu_m3);
    end

    // Add c0 with the rounding half
    always_ff @(posedge i_clk) begin
      y_r <= ((Y_W'(x0_d[7]) <<< FRAC) | Y_W'(1 << (FRAC - 1))) + Y_W'(m3_r >>> MU_FRAC);
    end

    // Delay side terms
    always_ff @(posedge i_clk) begin
      slope_d[0] <= slope_r;
      slope_d[1] <= slope_d[0];
      c2_d[0]    <= c2_r;
      c2_d[1]    <= c2_d[0];
      c1_d[0]    <= c1_r;
      c1_d[1]    <= c1_d[0];
      x0_d[0]    <= x0_r;
      for (int s = 1; s < 8; s++) begin
        x0_d[s] <= x0_d[s-1];
      end
    end

    assign y_round[rail] = y_r >>> FRAC;
  end

  // Saturate to 12 bits
  sample_t y_out_r;

  always_ff @(posedge i_clk) begin
    y_out_r.re <= (y_round[0] > Y_MAX) ? Y_MAX[SAMPLE_W-1:0] :
        (y_round[0] < Y_MIN) ? Y_MIN[SAMPLE_W-1:0] : y_round[0][SAMPLE_W-1:0];
    y_out_r.im <= (y_round[1] > Y_MAX) ? Y_MAX[SAMPLE_W-1:0] :
        (y_round[1] < Y_MIN) ? Y_MIN[SAMPLE_W-1:0] : y_round[1][SAMPLE_W-1:0];
  end

  assign o_y = y_out_r;

`ifndef SYNTHESIS
  localparam int LATENCY = 11;

  // The cubic overshoots full scale by at most a quarter
  localparam logic signed [Y_W-1:0] OVERSHOOT = Y_W'(2561);

  logic valid_d[LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < LATENCY; s++) begin
        valid_d[s] <= 1'b0;
      end
    end else begin
      valid_d[0] <= i_valid;
      for (int s = 1; s < LATENCY; s++) begin
        valid_d[s] <= valid_d[s-1];
      end
    end
  end

  default disable iff (!i_rst_n); a_overshoot :
  assert property (@(posedge i_clk) valid_d[LATENCY-2] |->
      (y_round[0] <= OVERSHOOT) && (y_round[0] >= -OVERSHOOT) &&
      (y_round[1] <= OVERSHOOT) && (y_round[1] >= -OVERSHOOT));

  a_known :
  assert property (@(posedge i_clk) valid_d[LATENCY-1] |-> !$isunknown(o_y));
`endif

endmodule
