// Sunfish-DSSS boundary bank direction

module snf_symbol_bank_dir
  import snf_pkg::*;
#(
    parameter int ACC_W  = SAMPLE_W + SF_W,
    parameter int SLOT_W = 2,
    parameter int DIR_W  = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic signed [5:0] i_shift,
    input logic signed [ANGLE_W-1:0] i_afc_phase,

    // Integral of the symbol that ends at a boundary, and its window slot
    input logic                     i_valid,
    input logic        [SLOT_W-1:0] i_slot,
    input logic signed [ ACC_W-1:0] i_sum_re,
    input logic signed [ ACC_W-1:0] i_sum_im,

    // Direction turned to the boundary, 3 cycles later, and the right shift
    // that reduced it to DIR_W bits
    output logic                     o_valid,
    output logic        [SLOT_W-1:0] o_slot,
    output logic signed [ DIR_W-1:0] o_re,
    output logic signed [ DIR_W-1:0] o_im,
    output logic        [       3:0] o_shift
);

  localparam int TURN_W = DIRECTION_TURN_W;
  localparam int TABLE_W = DIRECTION_TABLE_W;
  localparam int ROT_W = DIR_W + TABLE_W + 1;

  // Scale to 16 bits, reduce to 8 bits and turn by half the AFC phase
  logic dir_valid_r;
  logic [SLOT_W-1:0] dir_slot_r;
  logic signed [ACC_W-1:0] dir_sum_re_r;
  logic signed [ACC_W-1:0] dir_sum_im_r;
  logic signed [ANGLE_W-1:0] dir_afc_r;
  logic signed [CORDIC_W-1:0] norm_re;
  logic signed [CORDIC_W-1:0] norm_im;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) dir_valid_r <= 1'b0;
    else dir_valid_r <= i_valid;
    dir_slot_r <= i_slot;
    dir_sum_re_r <= i_sum_re;
    dir_sum_im_r <= i_sum_im;
    dir_afc_r <= i_afc_phase;
  end

  snf_symbol_norm #(
      .IN_W(ACC_W)
  ) u_norm_re (
      .i_value(dir_sum_re_r),
      .i_shift(i_shift),
      .o_value(norm_re)
  );

  snf_symbol_norm #(
      .IN_W(ACC_W)
  ) u_norm_im (
      .i_value(dir_sum_im_r),
      .i_shift(i_shift),
      .o_value(norm_im)
  );

  logic reduce_valid_r;
  logic [SLOT_W-1:0] reduce_slot_r;
  logic signed [CORDIC_W-1:0] reduce_re_r;
  logic signed [CORDIC_W-1:0] reduce_im_r;
  logic [TURN_W-1:0] reduce_step_r;
  logic [3:0] dir_shift;
  logic [ANGLE_W-1:0] half_angle;

  assign half_angle = ANGLE_W'(dir_afc_r >>> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) reduce_valid_r <= 1'b0;
    else reduce_valid_r <= dir_valid_r;
    reduce_slot_r <= dir_slot_r;
    reduce_re_r <= norm_re;
    reduce_im_r <= norm_im;
    reduce_step_r <= TURN_W'((half_angle + ANGLE_W'(1 << (ANGLE_W - TURN_W - 1))) >>
                             (ANGLE_W - TURN_W));
  end

  assign dir_shift = direction_shift(reduce_re_r, reduce_im_r, DIR_W);

  logic turn_valid_r;
  logic [SLOT_W-1:0] turn_slot_r;
  logic signed [DIR_W-1:0] turn_re_r;
  logic signed [DIR_W-1:0] turn_im_r;
  logic [3:0] turn_shift_r;
  logic signed [TABLE_W-1:0] turn_cos_r;
  logic signed [TABLE_W-1:0] turn_sin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) turn_valid_r <= 1'b0;
    else turn_valid_r <= reduce_valid_r;
    turn_slot_r <= reduce_slot_r;
    turn_re_r <= DIR_W'(reduce_re_r >>> dir_shift);
    turn_im_r <= DIR_W'(reduce_im_r >>> dir_shift);
    turn_shift_r <= dir_shift;
    turn_sin_r <= direction_sine(reduce_step_r);
    turn_cos_r <= direction_sine(reduce_step_r + TURN_W'(1 << (TURN_W - 2)));
  end

  assign o_valid = turn_valid_r;
  assign o_slot = turn_slot_r;
  assign o_shift = turn_shift_r;
  assign o_re = DIR_W'((ROT_W'(turn_re_r) * ROT_W'(turn_cos_r) -
                        ROT_W'(turn_im_r) * ROT_W'(turn_sin_r)) >>> TABLE_W);
  assign o_im = DIR_W'((ROT_W'(turn_re_r) * ROT_W'(turn_sin_r) +
                        ROT_W'(turn_im_r) * ROT_W'(turn_cos_r)) >>> TABLE_W);

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("snf_symbol_bank_dir: unknown direction valid");
`endif

endmodule
