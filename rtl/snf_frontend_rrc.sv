// Frontend root-raised-cosine filter

module snf_frontend_rrc
  import snf_pkg::*;
#(
    parameter int IN_W = SAMPLE_W + 1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    input  logic signed [            IN_W-1:0] i_re,
    input  logic signed [            IN_W-1:0] i_im,
    input  logic        [RRC_COEFS*COEF_W-1:0] i_coef,
    output logic                               o_valid,
    output sample_t                            o_sample,
    output logic                               o_saturated
);

  localparam int RAILS = 2;
  localparam int PRE_W = IN_W + 1;
  localparam int PROD_W = PRE_W + COEF_W;
  localparam int LOW_W = COEF_W / 2;
  localparam int HIGH_W = COEF_W - LOW_W;
  localparam int LOW_PROD_W = PRE_W + LOW_W;
  localparam int PROD_DROP = 3;
  localparam int ACC_W = PROD_W - PROD_DROP + $clog2(RRC_COEFS);
  localparam int OUT_SHIFT = COEF_W - 1 - PROD_DROP;
  localparam logic signed [ACC_W-1:0] HALF_LSB = ACC_W'(1) <<< (OUT_SHIFT - 1);
  localparam logic signed [ACC_W-1:0] OUT_MAX = ACC_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [ACC_W-1:0] OUT_MIN = -ACC_W'(2 ** (SAMPLE_W - 1));
  localparam int LEVELS = $clog2(RRC_COEFS);
  localparam int STAGES = LEVELS + 4;

  function automatic int level_count(int level);
    int count = RRC_COEFS;
    for (int step = 0; step < level; step++) count = (count + 1) / 2;
    return count;
  endfunction

  logic signed [  COEF_W-1:0] coef       [RRC_COEFS];
  logic        [   LOW_W-1:0] coef_low   [RRC_COEFS];
  logic signed [  HIGH_W-1:0] coef_high_r[RRC_COEFS];
  logic signed [    IN_W-1:0] sample_in  [    RAILS];
  logic signed [   ACC_W-1:0] total      [    RAILS];
  logic        [  STAGES-1:0] valid_r;
  logic signed [SAMPLE_W-1:0] out_r      [    RAILS];
  logic        [   RAILS-1:0] clipped;
  logic                       out_sat_r;

  for (genvar k = 0; k < RRC_COEFS; k++) begin : g_coef
    assign coef[k] = i_coef[k*COEF_W+:COEF_W];
    assign coef_low[k] = coef[k][LOW_W-1:0];
  end

  // Hold the upper coefficient bits for the stage after the pre-adders, so
  // that both halves of a product use the same coefficient
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RRC_COEFS; k++) coef_high_r[k] <= coef[k][COEF_W-1:LOW_W];
  end

  assign sample_in[0] = i_re;
  assign sample_in[1] = i_im;

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
    logic signed [      IN_W-1:0] line_r   [ RRC_TAPS];
    logic signed [      IN_W-1:0] line_nxt [ RRC_TAPS];
    logic signed [     PRE_W-1:0] tap_sum_r[RRC_COEFS];
    logic signed [     PRE_W-1:0] pre_r    [RRC_COEFS];
    logic signed [LOW_PROD_W-1:0] low_r    [RRC_COEFS];
    logic signed [    PROD_W-1:0] product  [RRC_COEFS];
    logic signed [     ACC_W-1:0] product_r[RRC_COEFS];
    logic signed [     ACC_W-1:0] rounded;

    // Shift the delay line once per sample
    always_comb begin
      line_nxt = line_r;
      if (!i_rst_n) begin
        for (int tap = 0; tap < RRC_TAPS; tap++) line_nxt[tap] = '0;
      end else if (i_valid) begin
        line_nxt[0] = sample_in[rail];
        for (int tap = 1; tap < RRC_TAPS; tap++) line_nxt[tap] = line_r[tap-1];
      end
    end

    always_ff @(posedge i_clk) line_r <= line_nxt;

    // Add the symmetric taps of the next line, so that each sum is ready in
    // the cycle its line is. The sums see the reset through the next line.
    always_ff @(posedge i_clk) begin
      for (int k = 0; k < RRC_COEFS - 1; k++) begin
        tap_sum_r[k] <= PRE_W'(line_nxt[k]) + PRE_W'(line_nxt[RRC_TAPS-1-k]);
      end
      tap_sum_r[RRC_COEFS-1] <= PRE_W'(line_nxt[RRC_DELAY]);
    end

    // Multiply by the lower coefficient bits in the pre-add stage and by the
    // upper bits in the next, because a whole 14 x 16 multiply in one stage
    // missed the clock in the whole-top synthesis. The sum is exact.
    always_ff @(posedge i_clk) begin
      for (int k = 0; k < RRC_COEFS; k++) begin
        pre_r[k] <= tap_sum_r[k];
        low_r[k] <= tap_sum_r[k] * $signed({1'b0, coef_low[k]});
      end
    end

    for (genvar k = 0; k < RRC_COEFS; k++) begin : g_mult
      assign product[k] = ((PROD_W'(pre_r[k]) * PROD_W'(coef_high_r[k])) <<< LOW_W) +
          PROD_W'(low_r[k]);
    end

    always_ff @(posedge i_clk) begin
      for (int k = 0; k < RRC_COEFS; k++) begin
        product_r[k] <= ACC_W'(product[k] >>> PROD_DROP);
      end
    end

    // Sum the products, one tree level per stage
    for (genvar level = 1; level <= LEVELS; level++) begin : g_level
      localparam int COUNT = level_count(level);
      localparam int PREVIOUS = level_count(level - 1);
      logic signed [ACC_W-1:0] sum_r[COUNT];
      logic signed [ACC_W-1:0] operand[PREVIOUS];

      if (level == 1) begin : g_first
        assign operand = product_r;
      end else begin : g_next
        assign operand = g_level[level-1].sum_r;
      end

      for (genvar node = 0; node < COUNT; node++) begin : g_node
        if (2 * node + 1 < PREVIOUS) begin : g_add
          always_ff @(posedge i_clk) sum_r[node] <= operand[2*node] + operand[2*node+1];
        end else begin : g_pass
          always_ff @(posedge i_clk) sum_r[node] <= operand[2*node];
        end
      end
    end

    assign total[rail] = g_level[LEVELS].sum_r[0];

    // Round and saturate
    assign rounded = (total[rail] + HALF_LSB) >>> OUT_SHIFT;
    assign clipped[rail] = (rounded > OUT_MAX) || (rounded < OUT_MIN);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_r[rail] <= '0;
      end else if (valid_r[STAGES-2]) begin
        if (rounded > OUT_MAX) out_r[rail] <= OUT_MAX[SAMPLE_W-1:0];
        else if (rounded < OUT_MIN) out_r[rail] <= OUT_MIN[SAMPLE_W-1:0];
        else out_r[rail] <= rounded[SAMPLE_W-1:0];
      end
    end
  end

  // Carry the valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      out_sat_r <= 1'b0;
    end else begin
      valid_r   <= {valid_r[STAGES-2:0], i_valid};
      out_sat_r <= valid_r[STAGES-2] && (clipped != '0);
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_sample.re = out_r[0];
  assign o_sample.im = out_r[1];
  assign o_saturated = out_sat_r;

`ifndef SYNTHESIS
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_valid, o_sample, o_saturated}
  ));
  c_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_saturated);
`endif

endmodule
