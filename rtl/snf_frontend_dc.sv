// Frontend DC removal

module snf_frontend_dc
  import snf_pkg::*;
#(
    parameter int OUT_W  = SAMPLE_W + 1,
    parameter int SHIFTS = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  sample_t                  i_sample,
    input  logic        [SHIFTS-1:0] i_select,
    output logic                     o_valid,
    output logic signed [ OUT_W-1:0] o_re,
    output logic signed [ OUT_W-1:0] o_im
);

  localparam int FRAC_W = 16;
  localparam int MEAN_W = SAMPLE_W + FRAC_W;
  localparam int RAILS = 2;
  localparam logic signed [MEAN_W-1:0] HALF_LSB = MEAN_W'(1) <<< (FRAC_W - 1);

  logic signed [SAMPLE_W-1:0] sample_in   [RAILS];
  logic signed [   OUT_W-1:0] result      [RAILS];
  logic                       valid_r;
  logic                       out_valid_r;

  assign sample_in[0] = i_sample.re;
  assign sample_in[1] = i_sample.im;

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
    logic signed [  MEAN_W-1:0] mean_r;
    logic signed [  MEAN_W-1:0] mean_nxt;
    logic        [  MEAN_W-1:0] csa_a;
    logic        [  MEAN_W-1:0] csa_b;
    logic        [  MEAN_W-1:0] csa_c;
    logic        [  MEAN_W-1:0] csa_sum;
    logic        [  MEAN_W-2:0] csa_majority;
    logic        [  MEAN_W-1:0] csa_carry;
    logic signed [  MEAN_W-1:0] sample_wide;
    logic        [  SHIFTS-1:0] mean_pick    [MEAN_W];
    logic        [  SHIFTS-1:0] sample_pick  [MEAN_W];
    logic signed [SAMPLE_W-1:0] mean_rounded;
    logic signed [SAMPLE_W-1:0] sample_r;
    logic signed [SAMPLE_W-1:0] mean_round_r;
    logic signed [   OUT_W-1:0] out_r;

    // Form the loop operands
    // Both variable shifts are AND-OR selects on the registered one-hot shift,
    // because a barrel shifter in front of the carry-save add and the 28-bit
    // add does not fit in one cycle.
    assign sample_wide = {{FRAC_W{sample_in[rail][SAMPLE_W-1]}}, sample_in[rail]};
    assign csa_a = mean_r;

    for (genvar position = 0; position < MEAN_W; position++) begin : g_position
      for (genvar shift = 0; shift < SHIFTS; shift++) begin : g_shift
        localparam int MEAN_SOURCE = (position + shift < MEAN_W) ? position + shift : MEAN_W - 1;

        assign mean_pick[position][shift] = i_select[shift] & mean_r[MEAN_SOURCE];
        if (position + shift >= FRAC_W) begin : g_sample
          assign sample_pick[position][shift] = i_select[shift] & sample_wide[position+shift-FRAC_W];
        end else begin : g_zero
          assign sample_pick[position][shift] = 1'b0;
        end
      end

      assign csa_b[position] = ~(|mean_pick[position]);
      assign csa_c[position] = |sample_pick[position];
    end

    // Compress to sum and carry
    // The carry word's free LSB takes the +1 that completes the negation of
    // csa_b, so the loop holds a single carry-propagate add.
    assign csa_sum = csa_a ^ csa_b ^ csa_c;
    assign csa_majority = (MEAN_W - 1)'((csa_a & csa_b) | (csa_a & csa_c) | (csa_b & csa_c));
    assign csa_carry = {csa_majority, 1'b1};
    assign mean_nxt = csa_sum + csa_carry;

    // Update the mean
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        mean_r <= '0;
      end else if (i_valid) begin
        mean_r <= mean_nxt;
      end
    end

    // Round the mean to whole LSBs
    assign mean_rounded = SAMPLE_W'((mean_r + HALF_LSB) >>> FRAC_W);

    always_ff @(posedge i_clk) begin
      sample_r     <= sample_in[rail];
      mean_round_r <= mean_rounded;
    end

    // Subtract the mean
    always_ff @(posedge i_clk) begin
      out_r <= OUT_W'(sample_r) - OUT_W'(mean_round_r);
    end

    assign result[rail] = out_r;

`ifndef SYNTHESIS
    // Mean stays inside the range that its width was sized for
    localparam logic signed [MEAN_W-1:0] MEAN_MAX = MEAN_W'((2 ** (SAMPLE_W - 1) - 1) * 2 ** FRAC_W + 2 ** (FRAC_W - 1) - 1);
    a_mean_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mean_r <= MEAN_MAX);
`endif
  end

  // Carry the valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      valid_r     <= i_valid;
      out_valid_r <= valid_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_re = result[0];
  assign o_im = result[1];

`ifndef SYNTHESIS
  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(i_select));
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_re, o_im}));
`endif

endmodule
