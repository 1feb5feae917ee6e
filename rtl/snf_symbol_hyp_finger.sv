// Sunfish-DSSS hypothesis products of one finger

module snf_symbol_hyp_finger
  import snf_pkg::*;
#(
    parameter int ACC_W   = SAMPLE_W + SF_W,
    parameter int DEPTH_W = 4,
    parameter int RAM_W   = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        [    SF_W-1:0] i_sf,
    input logic signed [         5:0] i_shift,
    input logic        [    SF_W-1:0] i_offset[NUM_HYPS],
    input logic        [NUM_HYPS-1:0] i_hyp_on,

    // Search state of the hypotheses
    input logic i_restart,
    input logic i_searching,
    input logic i_uw_mode,
    input logic i_main,
    input logic i_active,
    input logic i_locked,

    // Chips of this finger
    input logic                      i_chip_valid,
    input sample_t                   i_chip,
    input logic    [       SF_W-1:0] i_chip_in_sym,
    input logic    [SYM_INDEX_W-1:0] i_sym_index,

    // Hypothesis the buffer is read on, its offset, and the aligned frame
    // that ends its symbols once the chips carry the new flags
    input logic                   i_sourced,
    input logic [      HYP_W-1:0] i_source,
    input logic [      HYP_W-1:0] i_source_next,
    input logic [       SF_W-1:0] i_source_offset,
    input logic                   i_framed,
    input logic [SYM_INDEX_W-1:0] i_frame_bias,

    // Buffer read, whether this search wrote the word read, and the newest
    // symbol kept on the source
    input  logic                     i_read,
    input  logic [HYP_W+DEPTH_W-1:0] i_read_addr,
    output logic [        RAM_W-1:0] o_read_data,
    output logic                     o_read_written,
    output logic                     o_write_due,
    output logic [HYP_W+DEPTH_W-1:0] o_write_addr,
    output logic                     o_source_has_last,
    output logic [  SYM_INDEX_W-1:0] o_source_last,

    // Products of every hypothesis, tagged with the symbol index of the boundary chip
    output logic                          o_product_valid,
    output logic        [      HYP_W-1:0] o_product_hyp,
    output logic        [SYM_INDEX_W-1:0] o_product_tag,
    output logic signed [   CORDIC_W-1:0] o_product_re,
    output logic signed [   CORDIC_W-1:0] o_product_im
);

  localparam int RAM_DEPTH = NUM_HYPS << DEPTH_W;
  localparam int RAM_ADDR_W = HYP_W + DEPTH_W;
  localparam int PRODUCT_W = 2 * CORDIC_W;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [CORDIC_W-1:0] norm_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // Count the finger's own chips after the unique word, because the symbol
  // phase command rewrites the generator flags under them
  logic [       SF_W-1:0] next_cis_r;
  logic [SYM_INDEX_W-1:0] next_gs_r;
  logic [       SF_W-1:0] chip_cis;
  logic [SYM_INDEX_W-1:0] chip_gs;

  assign chip_cis = i_uw_mode ? next_cis_r : i_chip_in_sym;
  assign chip_gs  = i_uw_mode ? next_gs_r : i_sym_index;

  logic [SF_W-1:0] last_chip_r;

  always_ff @(posedge i_clk) begin
    last_chip_r <= i_sf - 1'b1;
    if (i_chip_valid) begin
      if (chip_cis >= last_chip_r) begin
        next_cis_r <= '0;
        next_gs_r  <= chip_gs + 1'b1;
      end else begin
        next_cis_r <= chip_cis + 1'b1;
        next_gs_r  <= chip_gs;
      end
    end
  end

  // Follow a finger other than the main one only while it is active. Its
  // hypotheses start again after a chip whose flags do not follow the last,
  // and after the unique word a finger that stops or had no chip yet is left
  // out, because its own count no longer names its chips.
  logic seen_r;
  logic stopped_r;
  logic chip_jump;
  logic bank_reset;

  assign chip_jump = i_chip_valid && seen_r && !i_uw_mode &&
      (i_chip_in_sym != next_cis_r || i_sym_index != next_gs_r);
  assign bank_reset = !i_main && (!i_active || chip_jump);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || !i_active) seen_r <= 1'b0;
    else if (i_chip_valid) seen_r <= 1'b1;
    if (!i_rst_n || i_restart) stopped_r <= 1'b0;
    else if (i_uw_mode && !i_main && (!i_active || !seen_r)) stopped_r <= 1'b1;
  end

  // Follow the aligned frame on the source. A chip ends the running symbol
  // when its tag is ahead of that of the boundary that started the symbol, so
  // a frame boundary before the source's own takes its place and none is taken
  // twice. The first chip on the new flags takes that boundary from the own
  // count, where the boundary chip itself still counts as before it. Tags lie
  // a few symbols apart at most, so only their low bits are compared.
  localparam int AHEAD_W = 3;

  logic framed_r;
  logic [AHEAD_W-1:0] start_tag_r;
  logic [AHEAD_W-1:0] own_tag;
  logic [AHEAD_W-1:0] chip_tag;
  logic [AHEAD_W-1:0] last_tag;
  logic [AHEAD_W-1:0] ahead;
  logic frame_hit;

  assign own_tag = chip_gs[AHEAD_W-1:0] - AHEAD_W'(chip_cis <= i_source_offset);
  assign chip_tag = i_sym_index[AHEAD_W-1:0] + i_frame_bias[AHEAD_W-1:0];
  assign last_tag = framed_r ? start_tag_r : own_tag;
  assign ahead = chip_tag - last_tag;
  assign frame_hit = ahead != '0 && !ahead[AHEAD_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) framed_r <= 1'b0;
    else if (i_framed && i_chip_valid) framed_r <= 1'b1;
    if (i_framed && i_chip_valid) start_tag_r <= frame_hit ? chip_tag : last_tag;
  end

  // Stage 1: running sum and boundary match
  acc_t sum_re_r;
  acc_t sum_im_r;
  logic h1_valid_r;
  logic [NUM_HYPS-1:0] h1_hit_r;
  acc_t h1_sum_re_r;
  acc_t h1_sum_im_r;
  logic [SYM_INDEX_W-1:0] h1_gs_r;
  logic [NUM_HYPS-1:0] hit;

  always_comb begin
    for (int h = 0; h < NUM_HYPS; h++) begin
      if (i_framed) hit[h] = i_chip_valid && !stopped_r && frame_hit && i_source == HYP_W'(h);
      else
        hit[h] = i_chip_valid && i_searching && i_hyp_on[h] && !stopped_r &&
            (chip_cis == i_offset[h]) && (!i_uw_mode || !i_sourced || i_source == HYP_W'(h));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_re_r <= '0;
      sum_im_r <= '0;
    end else if (i_chip_valid) begin
      sum_re_r <= sum_re_r + ACC_W'(i_chip.re);
      sum_im_r <= sum_im_r + ACC_W'(i_chip.im);
    end
    h1_sum_re_r <= sum_re_r;
    h1_sum_im_r <= sum_im_r;
    h1_gs_r <= i_framed ? i_sym_index + i_frame_bias : chip_gs;
    h1_hit_r <= hit;
  end

  // Stage 2: symbol integral from the stored sum of the previous boundary
  acc_t sum_last_re_r[NUM_HYPS];
  acc_t sum_last_im_r[NUM_HYPS];
  logic [NUM_HYPS-1:0] started_r;
  logic [HYP_W-1:0] h1_hyp;
  logic h2_valid_r;
  logic [HYP_W-1:0] h2_hyp_r;
  logic [SYM_INDEX_W-1:0] h2_tag_r;
  acc_t h2_re_r;
  acc_t h2_im_r;

  // Select with the one-hot boundary match, to keep an encoder out of the subtract's path
  acc_t h1_last_re;
  acc_t h1_last_im;

  always_comb begin
    h1_hyp = '0;
    h1_last_re = '0;
    h1_last_im = '0;
    for (int h = 0; h < NUM_HYPS; h++) begin
      h1_hyp |= h1_hit_r[h] ? HYP_W'(h) : '0;
      h1_last_re |= h1_hit_r[h] ? sum_last_re_r[h] : '0;
      h1_last_im |= h1_hit_r[h] ? sum_last_im_r[h] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    h2_re_r  <= h1_sum_re_r - h1_last_re;
    h2_im_r  <= h1_sum_im_r - h1_last_im;
    h2_tag_r <= h1_gs_r;
    h2_hyp_r <= h1_hyp;
    if (h1_valid_r) begin
      sum_last_re_r[h1_hyp] <= h1_sum_re_r;
      sum_last_im_r[h1_hyp] <= h1_sum_im_r;
    end
  end

  // Stage 3: scale to 16 bits
  logic h3_valid_r;
  logic [HYP_W-1:0] h3_hyp_r;
  logic [SYM_INDEX_W-1:0] h3_tag_r;
  norm_t h3_re;
  norm_t h3_im;
  norm_t h3_re_r;
  norm_t h3_im_r;
  norm_t h3_prev_re_r;
  norm_t h3_prev_im_r;
  norm_t prev_re_r[NUM_HYPS];
  norm_t prev_im_r[NUM_HYPS];

  snf_symbol_norm #(
      .IN_W(ACC_W)
  ) u_norm_re (
      .i_value(h2_re_r),
      .i_shift(i_shift),
      .o_value(h3_re)
  );

  snf_symbol_norm #(
      .IN_W(ACC_W)
  ) u_norm_im (
      .i_value(h2_im_r),
      .i_shift(i_shift),
      .o_value(h3_im)
  );

  always_ff @(posedge i_clk) begin
    h3_re_r <= h3_re;
    h3_im_r <= h3_im;
    h3_hyp_r <= h2_hyp_r;
    h3_tag_r <= h2_tag_r;
    h3_prev_re_r <= prev_re_r[h2_hyp_r];
    h3_prev_im_r <= prev_im_r[h2_hyp_r];
  end

  // Stage 4: products with the previous symbol of the same hypothesis
  logic [NUM_HYPS-1:0] has_prev_r;
  logic h4_valid_r;
  logic [HYP_W-1:0] h4_hyp_r;
  logic [SYM_INDEX_W-1:0] h4_tag_r;
  product_t h4_rr_r;
  product_t h4_ii_r;
  product_t h4_ir_r;
  product_t h4_ri_r;

  always_ff @(posedge i_clk) begin
    h4_rr_r  <= h3_re_r * h3_prev_re_r;
    h4_ii_r  <= h3_im_r * h3_prev_im_r;
    h4_ir_r  <= h3_im_r * h3_prev_re_r;
    h4_ri_r  <= h3_re_r * h3_prev_im_r;
    h4_hyp_r <= h3_hyp_r;
    h4_tag_r <= h3_tag_r;
    if (h3_valid_r) begin
      prev_re_r[h3_hyp_r] <= h3_re_r;
      prev_im_r[h3_hyp_r] <= h3_im_r;
    end
  end

  // Stage 5: differential product, 2^-16
  logic h5_valid_r;
  logic [HYP_W-1:0] h5_hyp_r;
  logic [SYM_INDEX_W-1:0] h5_tag_r;
  norm_t h5_re_r;
  norm_t h5_im_r;
  product_t h4_dre;
  product_t h4_dim;

  assign h4_dre = h4_rr_r + h4_ii_r;
  assign h4_dim = h4_ir_r - h4_ri_r;

  always_ff @(posedge i_clk) begin
    h5_re_r  <= CORDIC_W'(h4_dre >>> CORDIC_W);
    h5_im_r  <= CORDIC_W'(h4_dim >>> CORDIC_W);
    h5_hyp_r <= h4_hyp_r;
    h5_tag_r <= h4_tag_r;
  end

  // Pipeline control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || bank_reset) begin
      h1_valid_r <= 1'b0;
      h2_valid_r <= 1'b0;
      h3_valid_r <= 1'b0;
      h4_valid_r <= 1'b0;
      h5_valid_r <= 1'b0;
      started_r  <= '0;
      has_prev_r <= '0;
    end else begin
      h1_valid_r <= |hit;
      h2_valid_r <= h1_valid_r && started_r[h1_hyp];
      h3_valid_r <= h2_valid_r;
      h4_valid_r <= h3_valid_r && has_prev_r[h3_hyp_r];
      h5_valid_r <= h4_valid_r;
      if (h1_valid_r) started_r[h1_hyp] <= 1'b1;
      if (h3_valid_r) has_prev_r[h3_hyp_r] <= 1'b1;
    end
  end

  // Keep the products of the main finger, and of another finger while it is
  // in lock, each tagged with the symbol index of its boundary chip
  // The tags are a packed array on purpose. Yosys infers an unpacked one as a
  // memory, moves the register of o_source_last onto its read address and
  // leaves the 16-way select after the flop, on the read decision's path.
  logic [NUM_HYPS-1:0][SYM_INDEX_W-1:0] last_r;
  logic [NUM_HYPS-1:0] has_last_r;
  logic ram_we;
  logic [RAM_ADDR_W-1:0] ram_waddr;
  logic [RAM_W-1:0] ram_wdata;

  assign ram_we = h5_valid_r && (i_main || (i_locked && !stopped_r)) && !bank_reset;
  assign ram_waddr = {h5_hyp_r, h5_tag_r[DEPTH_W-1:0]};
  assign ram_wdata = RAM_W'({h5_tag_r, h5_im_r, h5_re_r});
  assign o_write_due = h5_valid_r;
  assign o_write_addr = ram_waddr;

  assign o_product_valid = h5_valid_r && !bank_reset;
  assign o_product_hyp = h5_hyp_r;
  assign o_product_tag = h5_tag_r;
  assign o_product_re = h5_re_r;
  assign o_product_im = h5_im_r;

  snf_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_wmask('1),
      .i_re   (i_read),
      .i_raddr(i_read_addr),
      .o_rdata(o_read_data)
  );

  // Mark the words written in this search, in flops beside the RAM. The
  // restart clears every mark and wins over a write in the same cycle, so a
  // word left by an earlier search never counts.
  logic [RAM_DEPTH-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) written_r <= '0;
    else if (ram_we) written_r[ram_waddr] <= 1'b1;
    if (!i_rst_n || i_restart) o_read_written <= 1'b0;
    else if (i_read) o_read_written <= written_r[i_read_addr];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || bank_reset) has_last_r <= '0;
    else if (ram_we) has_last_r[h5_hyp_r] <= 1'b1;
    if (ram_we) last_r[h5_hyp_r] <= h5_tag_r;
  end

  // Keep the source's newest symbol in registers, loaded with the value the
  // select would give next cycle, so that the read starts from flops
  logic [HYP_W-1:0] source_sel;
  logic source_write;

  assign source_sel   = i_sourced ? i_source : i_source_next;
  assign source_write = ram_we && h5_hyp_r == source_sel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || bank_reset) o_source_has_last <= 1'b0;
    else o_source_has_last <= has_last_r[source_sel] || source_write;
    o_source_last <= source_write ? h5_tag_r : last_r[source_sel];
  end

`ifndef SYNTHESIS
  a_one_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit))
  else $error("snf_symbol_hyp_finger: two hypotheses on one chip");

  a_ram_no_collision :
  assert property (@(posedge i_clk) (ram_we && i_read) |-> ram_waddr != i_read_addr)
  else $error("snf_symbol_hyp_finger: buffer read and write collide");

  a_frame_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      (i_framed && framed_r && i_chip_valid && !stopped_r && frame_hit) |-> ahead == AHEAD_W'(1))
  else $error("snf_symbol_hyp_finger: chip flags skip %0d symbols of the aligned frame", ahead - 1);

  // Check that a marked word holds a product of its own address
  logic [RAM_ADDR_W-1:0] read_addr_r;

  always_ff @(posedge i_clk) if (i_read) read_addr_r <= i_read_addr;

  a_written_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_read_written |-> o_read_data[2*CORDIC_W+:DEPTH_W] == read_addr_r[DEPTH_W-1:0])
  else $error("snf_symbol_hyp_finger: marked word %0d holds another symbol", read_addr_r);

  a_prev_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (h2_valid_r && h3_valid_r) |-> h2_hyp_r != h3_hyp_r)
  else
    $error("snf_symbol_hyp_finger: hypothesis %0d completes in two consecutive cycles", h2_hyp_r);
`endif

endmodule
