// Sunfish-DSSS symbol decisions

module snf_symbol_decide
  import snf_pkg::*;
#(
    parameter int TAU_W   = 16,
    parameter int RECIP_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_dqpsk,
    input logic        [        3:0] i_soft_shift,
    input logic signed [ANGLE_W-1:0] i_afc_phase,
    input logic                      i_hyp_enable,
    input logic                      i_epoch,
    input logic                      i_clear,
    input logic        [   SF_W-1:0] i_sf,
    input logic        [        4:0] i_sf_log2,

    // CORDIC result and its tag
    input logic                          i_valid,
    input logic                          i_result_epoch,
    input logic        [   CORDIC_W-1:0] i_mag,
    input logic        [    ANGLE_W-1:0] i_phase,
    input logic                          i_data,
    input logic        [      HYP_W-1:0] i_hyp,
    input logic        [SYM_INDEX_W-1:0] i_index,
    input logic                          i_erasure,
    input logic        [NUM_FINGERS-1:0] i_fingers,
    input logic                          i_own,
    input logic                          i_tau_ok,
    input logic signed [      TAU_W-1:0] i_tau,
    input logic        [    RECIP_W-1:0] i_tau_recip,

    output hyp_decision_t        o_hyp,
    output logic           [1:0] o_hyp_turn,
    output logic                 o_hyp_own,
    output data_decision_t       o_data,
    output diff_phase_t          o_diff,

    // Timing error of a data symbol with a phase change
    output logic                          o_update_valid,
    output logic        [SYM_INDEX_W-1:0] o_update_index,
    output logic signed [      TAU_W-1:0] o_update_tau,
    output logic        [   CORDIC_W-1:0] o_update_mag
);

  localparam int C_W = ANGLE_W + 1;
  localparam int MAG_W = CORDIC_W + 1;
  localparam int PRODUCT_W = C_W + MAG_W;
  localparam logic signed [ANGLE_W-1:0] QUARTER = ANGLE_W'(1024);
  localparam logic signed [ANGLE_W-1:0] EIGHTH = ANGLE_W'(512);
  localparam logic signed [PRODUCT_W-1:0] SOFT_MAX = PRODUCT_W'(31);
  localparam int RECIP_FRACTION = 15;
  localparam int MANTISSA_FRACTION = 14;
  localparam int TAU_PRODUCT_W = 2 * TAU_W;
  localparam logic signed [TAU_PRODUCT_W-1:0] TAU_MAX = TAU_PRODUCT_W'((1 << (TAU_W - 2)) - 1);

  typedef struct packed {
    logic                   epoch;
    logic                   data;
    logic [HYP_W-1:0]       hyp;
    logic [SYM_INDEX_W-1:0] index;
    logic                   erasure;
    logic [NUM_FINGERS-1:0] fingers;
    logic                   own;
    logic                   tau_ok;
    logic [CORDIC_W-1:0]    mag;
    logic [ANGLE_W-1:0]     phase;
  } carry_t;

  logic [2:0] valid_r;
  carry_t carry_r[3];

  // Take the mantissa of SF, in units of 2^-14
  logic [RECIP_W-1:0] sf_mantissa_r;
  logic [SF_W+MANTISSA_FRACTION-1:0] sf_wide;

  assign sf_wide = (SF_W + MANTISSA_FRACTION)'(i_sf);

  always_ff @(posedge i_clk) begin
    if (i_sf_log2 <= 5'(MANTISSA_FRACTION)) begin
      sf_mantissa_r <= RECIP_W'(sf_wide << (5'(MANTISSA_FRACTION) - i_sf_log2));
    end else begin
      sf_mantissa_r <= RECIP_W'(sf_wide >> (i_sf_log2 - 5'(MANTISSA_FRACTION)));
    end
  end

  // Normalize the timing error alongside the decision: divide by the
  // mantissa of the energy, multiply by that of SF, then clamp
  logic signed [TAU_PRODUCT_W-1:0] tau_recip_r;
  logic signed [TAU_PRODUCT_W-1:0] tau_sf_r;
  logic signed [TAU_W-1:0] tau_r;
  logic signed [TAU_W-1:0] tau_divided;
  logic signed [TAU_PRODUCT_W-1:0] tau_scaled;

  assign tau_divided = TAU_W'(tau_recip_r >>> RECIP_FRACTION);
  assign tau_scaled  = tau_sf_r >>> MANTISSA_FRACTION;

  always_ff @(posedge i_clk) begin
    tau_recip_r <= i_tau * $signed(i_tau_recip);
    tau_sf_r <= tau_divided * $signed(sf_mantissa_r);
    if (tau_scaled > TAU_MAX) tau_r <= TAU_W'(TAU_MAX);
    else if (tau_scaled < -TAU_MAX) tau_r <= TAU_W'(-TAU_MAX);
    else tau_r <= TAU_W'(tau_scaled);
  end

  // Stage 1: remove the AFC phase
  logic signed [ANGLE_W-1:0] q1_phi_r;
  logic signed [ANGLE_W-1:0] q1_error_r;
  logic signed [ANGLE_W-1:0] phi_d;

  assign phi_d = ANGLE_W'(i_phase) - i_afc_phase;

  // Nearest phase change in quarter turns, or half turns for DBPSK
  logic [1:0] q1_turn_r;
  logic [1:0] q2_turn_r;
  logic [1:0] q3_turn_r;
  logic [ANGLE_W-1:0] phi_round;

  assign phi_round = ANGLE_W'(phi_d) + (i_dqpsk ? ANGLE_W'(EIGHTH) : ANGLE_W'(QUARTER));

  always_ff @(posedge i_clk) begin
    q1_turn_r <= i_dqpsk ? phi_round[ANGLE_W-1-:2] : {phi_round[ANGLE_W-1], 1'b0};
    q2_turn_r <= q1_turn_r;
    q3_turn_r <= q2_turn_r;
  end

  always_ff @(posedge i_clk) begin
    q1_phi_r <= phi_d + (i_dqpsk ? EIGHTH : '0);
    if (i_dqpsk) q1_error_r <= ANGLE_W'($signed(phi_d[ANGLE_W-3:0]));
    else q1_error_r <= ANGLE_W'($signed(phi_d[ANGLE_W-2:0]));
    carry_r[0] <= '{
        epoch: i_result_epoch,
        data: i_data,
        hyp: i_hyp,
        index: i_index,
        erasure: i_erasure,
        fingers: i_fingers,
        own: i_own,
        tau_ok: i_tau_ok,
        mag: i_mag,
        phase: i_phase
    };
  end

  // Stage 2: distances to the decision axes
  logic signed [C_W-1:0] q2_c_re_r;
  logic signed [C_W-1:0] q2_c_im_r;
  logic signed [ANGLE_W-1:0] q2_error_r;
  logic signed [ANGLE_W-1:0] phi_quarter;
  logic signed [C_W-1:0] abs_phi;
  logic signed [C_W-1:0] abs_quarter;

  assign phi_quarter = q1_phi_r - QUARTER;
  assign abs_phi = (q1_phi_r < 0) ? -C_W'(q1_phi_r) : C_W'(q1_phi_r);
  assign abs_quarter = (phi_quarter < 0) ? -C_W'(phi_quarter) : C_W'(phi_quarter);

  always_ff @(posedge i_clk) begin
    q2_c_re_r  <= C_W'(QUARTER) - abs_phi;
    q2_c_im_r  <= C_W'(QUARTER) - abs_quarter;
    q2_error_r <= q1_error_r;
    carry_r[1] <= carry_r[0];
  end

  // Stage 3: weight by the magnitude
  logic signed [PRODUCT_W-1:0] q3_re_r;
  logic signed [PRODUCT_W-1:0] q3_im_r;
  logic signed [  ANGLE_W-1:0] q3_error_r;

  always_ff @(posedge i_clk) begin
    q3_re_r <= q2_c_re_r * $signed({1'b0, carry_r[1].mag});
    q3_im_r <= q2_c_im_r * $signed({1'b0, carry_r[1].mag});
    q3_error_r <= q2_error_r;
    carry_r[2] <= carry_r[1];
  end

  // Stage 4: scale and clamp the soft values
  logic [4:0] soft_shift;
  logic signed [PRODUCT_W-1:0] re_scaled;
  logic signed [PRODUCT_W-1:0] im_scaled;
  logic signed [SOFT_W-1:0] soft_re;
  logic signed [SOFT_W-1:0] soft_im;
  logic signed [SOFT_W-1:0] soft0;
  logic signed [SOFT_W-1:0] soft1;
  logic phase_changed;

  // A small positive product floors to 0, which the stream keeps for erasures, so it gives +1
  function automatic logic signed [SOFT_W-1:0] clamp_soft(logic signed [PRODUCT_W-1:0] value);
    if (value > SOFT_MAX) return SOFT_W'(SOFT_MAX);
    if (value < -SOFT_MAX) return -SOFT_W'(SOFT_MAX);
    if (value == '0) return SOFT_W'(1);
    return value[SOFT_W-1:0];
  endfunction

  assign soft_shift = 5'd10 + 5'(i_soft_shift);
  assign re_scaled = q3_re_r >>> soft_shift;
  assign im_scaled = q3_im_r >>> soft_shift;
  assign soft_re = clamp_soft(re_scaled);
  assign soft_im = clamp_soft(im_scaled);

  always_comb begin
    if (carry_r[2].erasure) begin
      soft0 = '0;
      soft1 = '0;
    end else if (i_dqpsk) begin
      soft0 = soft_im;
      soft1 = soft_re;
    end else begin
      soft0 = soft_re;
      soft1 = '0;
    end
  end

  assign phase_changed = i_dqpsk ? (soft0 < 0 || soft1 < 0) : (soft0 < 0);

  // Drop results of an earlier burst
  logic current;

  assign current = valid_r[2] && carry_r[2].epoch == i_epoch && !i_clear;

  always_ff @(posedge i_clk) begin
    o_hyp.hyp <= carry_r[2].hyp;
    o_hyp.sym_index <= carry_r[2].index;
    o_hyp.soft0 <= soft0;
    o_hyp.soft1 <= soft1;
    o_hyp_turn <= q3_turn_r;
    o_hyp_own <= carry_r[2].own;

    o_data.sym_index <= carry_r[2].index;
    o_data.erasure <= carry_r[2].erasure;
    o_data.soft0 <= soft0;
    o_data.soft1 <= soft1;
    o_data.mag <= carry_r[2].erasure ? '0 : carry_r[2].mag;
    o_data.phase_error <= carry_r[2].erasure ? '0 : q3_error_r;
    o_data.fingers <= carry_r[2].fingers;

    o_diff.phase <= carry_r[2].phase;
    o_diff.mag <= carry_r[2].mag;

    o_update_index <= carry_r[2].index;
    o_update_tau <= tau_r;
    o_update_mag <= carry_r[2].mag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      o_hyp.valid <= 1'b0;
      o_data.valid <= 1'b0;
      o_diff.valid <= 1'b0;
      o_update_valid <= 1'b0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
      o_hyp.valid <= current && !carry_r[2].data && i_hyp_enable;
      o_data.valid <= current && carry_r[2].data;
      o_diff.valid <= current && carry_r[2].data && !carry_r[2].erasure;
      o_update_valid <= current && carry_r[2].data && !carry_r[2].erasure && carry_r[2].tau_ok &&
          phase_changed;
    end
  end

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_hyp.valid, o_data.valid, o_diff.valid, o_update_valid}
  ))
  else $error("snf_symbol_decide: unknown valid");

  a_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_data.valid |-> !$isunknown(o_data))
  else $error("snf_symbol_decide: unknown data decision");

  a_hyp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hyp.valid |-> !$isunknown(o_hyp))
  else $error("snf_symbol_decide: unknown hypothesis decision");

  a_soft_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data.valid |-> o_data.soft0 >= -31 && o_data.soft1 >= -31)
  else $error("snf_symbol_decide: soft value out of range");
`endif

endmodule
