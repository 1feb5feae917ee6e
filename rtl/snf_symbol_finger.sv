// Sunfish-DSSS per-finger symbol integrator

module snf_symbol_finger
  import snf_pkg::*;
#(
    parameter int ACC_W = SAMPLE_W + SF_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic signed [5:0] i_shift,
    input logic              i_odd,
    input logic              i_clear,
    input logic              i_phase_ok,

    input logic                      i_chip_valid,
    input sample_t                   i_chip,
    input logic                      i_sym_start,
    input logic                      i_sym_mid,
    input logic    [SYM_INDEX_W-1:0] i_sym_index,
    input logic                      i_active,
    input logic                      i_locked,

    // One event per whole symbol
    output logic                          o_event_valid,
    output logic        [SYM_INDEX_W-1:0] o_event_index,
    output logic                          o_event_d_ok,
    output logic                          o_event_contrib,
    output logic signed [   CORDIC_W-1:0] o_event_re,
    output logic signed [   CORDIC_W-1:0] o_event_im,
    output logic                          o_event_t_ok,
    output logic signed [ 2*CORDIC_W-1:0] o_event_error,
    output logic        [ 2*CORDIC_W-2:0] o_event_energy,
    output logic        [   CORDIC_W-1:0] o_event_power
);

  localparam int MID_W = ACC_W + 1;
  localparam int PRODUCT_W = 2 * CORDIC_W;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [MID_W-1:0] mid_t;
  typedef logic signed [CORDIC_W-1:0] norm_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  logic run;

  assign run = i_active && !i_clear;

  // Register the chip
  typedef struct packed {
    logic                   valid;
    sample_t                chip;
    logic                   sym_start;
    logic                   sym_mid;
    logic [SYM_INDEX_W-1:0] sym_index;
  } chip_t;

  chip_t chip_r;
  acc_t  chip_re;
  acc_t  chip_im;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chip_r.valid <= 1'b0;
    else chip_r.valid <= i_chip_valid;
    chip_r.chip <= i_chip;
    chip_r.sym_start <= i_sym_start;
    chip_r.sym_mid <= i_sym_mid;
    chip_r.sym_index <= i_sym_index;
  end

  assign chip_re = ACC_W'(chip_r.chip.re);
  assign chip_im = ACC_W'(chip_r.chip.im);

  // On-time integral, dumped at each symbol start
  acc_t acc_re_r;
  acc_t acc_im_r;
  logic [SYM_INDEX_W-1:0] acc_index_r;
  logic acc_running_r;
  logic acc_whole_r;
  logic dump_valid_r;
  acc_t dump_re_r;
  acc_t dump_im_r;
  logic [SYM_INDEX_W-1:0] dump_index_r;

  // Start a symbol at its flagged chip, or at a chip one symbol on from the
  // running one, because a step that moves a generator off its start chip
  // leaves that symbol without a flagged chip
  logic next_symbol;
  logic start;

  assign next_symbol = acc_running_r && chip_r.sym_index == acc_index_r + 1'b1;
  assign start = chip_r.sym_start || next_symbol;

  always_ff @(posedge i_clk) begin
    if (chip_r.valid) begin
      if (start) begin
        acc_re_r <= chip_re;
        acc_im_r <= chip_im;
        acc_index_r <= chip_r.sym_index;
        dump_re_r <= acc_re_r;
        dump_im_r <= acc_im_r;
        dump_index_r <= acc_index_r;
      end else begin
        acc_re_r <= acc_re_r + chip_re;
        acc_im_r <= acc_im_r + chip_im;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) begin
      acc_running_r <= 1'b0;
      acc_whole_r   <= 1'b0;
      dump_valid_r  <= 1'b0;
    end else begin
      dump_valid_r <= chip_r.valid && start && acc_whole_r &&
          (chip_r.sym_index == acc_index_r + 1'b1);
      if (chip_r.valid && start) begin
        acc_running_r <= 1'b1;
        acc_whole_r   <= i_phase_ok;
      end
    end
  end

  // Mid-symbol integral in half-chip units, so that an odd SF splits its middle chip
  mid_t mid_re_r;
  mid_t mid_im_r;
  logic [SYM_INDEX_W-1:0] mid_index_r;
  logic mid_whole_r;
  logic mid_dump_valid_r;
  mid_t mid_dump_re_r;
  mid_t mid_dump_im_r;
  logic [SYM_INDEX_W-1:0] mid_dump_index_r;
  logic mid_dump_ok_r;
  norm_t mid_norm_re;
  norm_t mid_norm_im;
  logic signed [5:0] mid_shift;
  norm_t z_re_r;
  norm_t z_im_r;
  logic [SYM_INDEX_W-1:0] z_index_r;
  logic z_ok_r;

  always_ff @(posedge i_clk) begin
    if (chip_r.valid) begin
      if (chip_r.sym_mid) begin
        mid_re_r <= i_odd ? MID_W'(chip_r.chip.re) : MID_W'(chip_re) <<< 1;
        mid_im_r <= i_odd ? MID_W'(chip_r.chip.im) : MID_W'(chip_im) <<< 1;
        mid_index_r <= chip_r.sym_index;
        mid_dump_re_r <= mid_re_r + (i_odd ? MID_W'(chip_r.chip.re) : '0);
        mid_dump_im_r <= mid_im_r + (i_odd ? MID_W'(chip_r.chip.im) : '0);
        mid_dump_index_r <= chip_r.sym_index;
      end else begin
        mid_re_r <= mid_re_r + (MID_W'(chip_re) <<< 1);
        mid_im_r <= mid_im_r + (MID_W'(chip_im) <<< 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) begin
      mid_whole_r <= 1'b0;
      mid_dump_valid_r <= 1'b0;
      mid_dump_ok_r <= 1'b0;
    end else begin
      mid_dump_valid_r <= chip_r.valid && chip_r.sym_mid;
      if (chip_r.valid && chip_r.sym_mid) begin
        mid_whole_r   <= i_phase_ok;
        mid_dump_ok_r <= mid_whole_r && (chip_r.sym_index == mid_index_r + 1'b1);
      end
    end
  end

  // Scale the mid-symbol integral
  assign mid_shift = i_shift + 6'sd1;

  snf_symbol_norm #(
      .IN_W(MID_W)
  ) u_norm_mid_re (
      .i_value(mid_dump_re_r),
      .i_shift(mid_shift),
      .o_value(mid_norm_re)
  );

  snf_symbol_norm #(
      .IN_W(MID_W)
  ) u_norm_mid_im (
      .i_value(mid_dump_im_r),
      .i_shift(mid_shift),
      .o_value(mid_norm_im)
  );

  always_ff @(posedge i_clk) begin
    if (mid_dump_valid_r) begin
      z_re_r <= mid_norm_re;
      z_im_r <= mid_norm_im;
      z_index_r <= mid_dump_index_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) z_ok_r <= 1'b0;
    else if (mid_dump_valid_r) z_ok_r <= mid_dump_ok_r;
  end

  // Stage 1: scale the symbol and take the mid-symbol integral
  logic s1_valid_r;
  logic [SYM_INDEX_W-1:0] s1_index_r;
  norm_t y_re;
  norm_t y_im;
  norm_t s1_re_r;
  norm_t s1_im_r;
  norm_t s1_z_re_r;
  norm_t s1_z_im_r;
  logic s1_z_ok_r;

  snf_symbol_norm #(
      .IN_W(ACC_W)
  ) u_norm_re (
      .i_value(dump_re_r),
      .i_shift(i_shift),
      .o_value(y_re)
  );

  snf_symbol_norm #(
      .IN_W(ACC_W)
  ) u_norm_im (
      .i_value(dump_im_r),
      .i_shift(i_shift),
      .o_value(y_im)
  );

  always_ff @(posedge i_clk) begin
    s1_re_r <= y_re;
    s1_im_r <= y_im;
    s1_index_r <= dump_index_r;
    s1_z_re_r <= z_re_r;
    s1_z_im_r <= z_im_r;
    s1_z_ok_r <= z_ok_r && (z_index_r == dump_index_r);
  end

  // Stage 2: products with the previous symbol and the transition difference
  norm_t prev_re_r;
  norm_t prev_im_r;
  logic [SYM_INDEX_W-1:0] prev_index_r;
  logic prev_ok_r;
  logic s2_valid_r;
  logic [SYM_INDEX_W-1:0] s2_index_r;
  logic s2_d_ok_r;
  logic s2_t_ok_r;
  product_t s2_rr_r;
  product_t s2_ii_r;
  product_t s2_ir_r;
  product_t s2_ri_r;
  product_t s2_power_re_r;
  product_t s2_power_im_r;
  norm_t s2_diff_re_r;
  norm_t s2_diff_im_r;
  norm_t s2_z_re_r;
  norm_t s2_z_im_r;
  logic s1_d_ok;
  logic signed [CORDIC_W:0] diff_re;
  logic signed [CORDIC_W:0] diff_im;

  assign s1_d_ok = prev_ok_r && (prev_index_r + 1'b1 == s1_index_r);
  assign diff_re = (CORDIC_W + 1)'(prev_re_r) - (CORDIC_W + 1)'(s1_re_r);
  assign diff_im = (CORDIC_W + 1)'(prev_im_r) - (CORDIC_W + 1)'(s1_im_r);

  always_ff @(posedge i_clk) begin
    s2_rr_r <= s1_re_r * prev_re_r;
    s2_ii_r <= s1_im_r * prev_im_r;
    s2_ir_r <= s1_im_r * prev_re_r;
    s2_ri_r <= s1_re_r * prev_im_r;
    s2_power_re_r <= s1_re_r * s1_re_r;
    s2_power_im_r <= s1_im_r * s1_im_r;
    s2_diff_re_r <= CORDIC_W'(diff_re >>> 1);
    s2_diff_im_r <= CORDIC_W'(diff_im >>> 1);
    s2_z_re_r <= s1_z_re_r;
    s2_z_im_r <= s1_z_im_r;
    s2_index_r <= s1_index_r;
    s2_d_ok_r <= s1_d_ok;
    s2_t_ok_r <= s1_d_ok && s1_z_ok_r;
    if (s1_valid_r) begin
      prev_re_r <= s1_re_r;
      prev_im_r <= s1_im_r;
      prev_index_r <= s1_index_r;
    end
  end

  // Stage 3: differential product, 2^-16, the timing products and the power
  logic s3_valid_r;
  logic [CORDIC_W-1:0] s3_power_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] s2_power;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SYM_INDEX_W-1:0] s3_index_r;
  logic s3_d_ok_r;
  logic s3_t_ok_r;
  norm_t s3_re_r;
  norm_t s3_im_r;
  product_t s3_zr_r;
  product_t s3_zi_r;
  product_t s3_er_r;
  product_t s3_ei_r;
  product_t s2_dre;
  product_t s2_dim;

  assign s2_dre   = s2_rr_r + s2_ii_r;
  assign s2_dim   = s2_ir_r - s2_ri_r;
  assign s2_power = s2_power_re_r + s2_power_im_r;

  always_ff @(posedge i_clk) begin
    s3_power_r <= s2_power[PRODUCT_W-1-:CORDIC_W];
    s3_re_r <= CORDIC_W'(s2_dre >>> CORDIC_W);
    s3_im_r <= CORDIC_W'(s2_dim >>> CORDIC_W);
    s3_zr_r <= s2_z_re_r * s2_diff_re_r;
    s3_zi_r <= s2_z_im_r * s2_diff_im_r;
    s3_er_r <= s2_diff_re_r * s2_diff_re_r;
    s3_ei_r <= s2_diff_im_r * s2_diff_im_r;
    s3_index_r <= s2_index_r;
    s3_d_ok_r <= s2_d_ok_r;
    s3_t_ok_r <= s2_t_ok_r;
  end

  // Stage 4: event
  product_t s3_error;
  product_t s3_energy;

  assign s3_error  = s3_zr_r + s3_zi_r;
  assign s3_energy = s3_er_r + s3_ei_r;

  always_ff @(posedge i_clk) begin
    o_event_index <= s3_index_r;
    o_event_re <= s3_re_r;
    o_event_im <= s3_im_r;
    o_event_error <= s3_error;
    o_event_energy <= (PRODUCT_W - 1)'(s3_energy);
    o_event_power <= s3_power_r;
    o_event_d_ok <= s3_d_ok_r;
    o_event_t_ok <= s3_t_ok_r;
    o_event_contrib <= s3_d_ok_r && i_locked && i_active;
  end

  // Pipeline control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      o_event_valid <= 1'b0;
      prev_ok_r <= 1'b0;
    end else begin
      s1_valid_r <= dump_valid_r;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      o_event_valid <= s3_valid_r;
      if (s1_valid_r) prev_ok_r <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_energy_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> !s3_energy[PRODUCT_W-1])
  else $error("snf_symbol_finger: transition energy overflow");

  a_start_mid_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chip_r.valid |-> !(chip_r.sym_start && chip_r.sym_mid))
  else $error("snf_symbol_finger: chip flagged as both symbol start and middle");

  a_event_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_event_valid))
  else $error("snf_symbol_finger: o_event_valid unknown");

  a_event_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event_valid |-> !$isunknown(
      {o_event_index, o_event_d_ok, o_event_contrib}
  ))
  else $error("snf_symbol_finger: unknown event fields");
`endif

endmodule
