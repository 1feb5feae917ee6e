// Sunfish-DSSS symbol timing hypotheses

module snf_symbol_hyp
  import snf_pkg::*;
#(
    parameter int ACC_W = SAMPLE_W + SF_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        [SF_W-1:0] i_sf,
    input logic signed [     5:0] i_shift,
    input logic                   i_clear,
    input logic                   i_start,

    // Main finger chips
    input logic                      i_chip_valid,
    input sample_t                   i_chip,
    input logic    [       SF_W-1:0] i_chip_in_sym,
    input logic    [SYM_INDEX_W-1:0] i_sym_index,

    // Unique word found
    input logic                   i_uw_found,
    input logic [      HYP_W-1:0] i_uw_hyp,
    input logic [SYM_INDEX_W-1:0] i_data_start,

    // Differential products for the hypothesis decisions
    output logic                          o_request_valid,
    output logic        [      HYP_W-1:0] o_request_hyp,
    output logic        [SYM_INDEX_W-1:0] o_request_index,
    output logic signed [   CORDIC_W-1:0] o_request_re,
    output logic signed [   CORDIC_W-1:0] o_request_im,

    // Symbol phase command and the first data symbol in progress
    output logic                          o_command_valid,
    output logic signed [         SF_W:0] o_command_delta,
    output logic signed [SYM_INDEX_W-1:0] o_command_offset,
    output logic        [SYM_INDEX_W-1:0] o_first_index,

    // Winner products of data symbols 0, 1, 2, ...
    output logic                       o_item_valid,
    output logic                       o_item_lost,
    output logic signed [CORDIC_W-1:0] o_item_re,
    output logic signed [CORDIC_W-1:0] o_item_im,
    input  logic                       i_item_ready,
    input  logic                       i_item_stop
);

  localparam int DEPTH_W = 4;
  localparam int DEPTH = 1 << DEPTH_W;
  localparam int RAM_DEPTH = NUM_HYPS * DEPTH;
  localparam int RAM_ADDR_W = HYP_W + DEPTH_W;
  localparam int RAM_W = 64;
  localparam int PRODUCT_W = 2 * CORDIC_W;
  localparam int OFFSET_SUM_W = SF_W + HYP_W;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [CORDIC_W-1:0] norm_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // Copy SF locally to take the register field's fan-out off the count paths
  logic [SF_W-1:0] sf_r;

  always_ff @(posedge i_clk) sf_r <= i_sf;

  // Hypothesis offsets, settling one stage per hypothesis after a change of SF
  logic [OFFSET_SUM_W-1:0] offset_sum_r[NUM_HYPS];
  logic [SF_W-1:0] offset[NUM_HYPS];
  logic [NUM_HYPS-1:0] hyp_on;

  always_ff @(posedge i_clk) begin
    offset_sum_r[0] <= '0;
    for (int h = 1; h < NUM_HYPS; h++) begin
      offset_sum_r[h] <= offset_sum_r[h-1] + OFFSET_SUM_W'(sf_r);
    end
  end

  // Register the selected offsets, to keep the SF compare out of the boundary and command paths
  always_ff @(posedge i_clk) begin
    for (int h = 0; h < NUM_HYPS; h++) begin
      if (sf_r >= SF_W'(NUM_HYPS)) offset[h] <= offset_sum_r[h][OFFSET_SUM_W-1:HYP_W];
      else offset[h] <= SF_W'(h);
      hyp_on[h] <= (sf_r >= SF_W'(NUM_HYPS)) || (SF_W'(h) < sf_r);
    end
  end

  // Search and winner state
  logic                   restart;
  logic                   searching_r;
  logic                   uw_mode_r;
  logic [      HYP_W-1:0] winner_r;
  logic [SYM_INDEX_W-1:0] data_start_r;
  logic [SYM_INDEX_W-1:0] first_bias_r;
  logic                   command_due_r;

  assign restart = i_clear || i_start;

  // Position of the next main-finger chip
  logic [       SF_W-1:0] next_cis_r;
  logic [SYM_INDEX_W-1:0] next_gs_r;
  logic [       SF_W-1:0] chip_cis;
  logic [SYM_INDEX_W-1:0] chip_gs;

  // Count the winner on its own chips after the unique word, because the
  // symbol phase command rewrites the generator flags under it.
  assign chip_cis = uw_mode_r ? next_cis_r : i_chip_in_sym;
  assign chip_gs  = uw_mode_r ? next_gs_r : i_sym_index;

  always_ff @(posedge i_clk) begin
    if (i_chip_valid) begin
      if (chip_cis + 1'b1 >= sf_r) begin
        next_cis_r <= '0;
        next_gs_r  <= chip_gs + 1'b1;
      end else begin
        next_cis_r <= chip_cis + 1'b1;
        next_gs_r  <= chip_gs;
      end
    end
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
      hit[h] = i_chip_valid && searching_r && hyp_on[h] && (chip_cis == offset[h]) &&
          (!uw_mode_r || winner_r == HYP_W'(h));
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
    h1_gs_r <= chip_gs;
    h1_hit_r <= hit;
  end

  // Stage 2: symbol integral from the stored sum of the previous boundary
  acc_t sum_last_re_r[NUM_HYPS];
  acc_t sum_last_im_r[NUM_HYPS];
  logic [SYM_INDEX_W-1:0] base_r[NUM_HYPS];
  logic [NUM_HYPS-1:0] started_r;
  logic [HYP_W-1:0] h1_hyp;
  logic h2_valid_r;
  logic [HYP_W-1:0] h2_hyp_r;
  logic [SYM_INDEX_W-1:0] h2_index_r;
  acc_t h2_re_r;
  acc_t h2_im_r;

  always_comb begin
    h1_hyp = '0;
    for (int h = 0; h < NUM_HYPS; h++) begin
      if (h1_hit_r[h]) h1_hyp = HYP_W'(h);
    end
  end

  always_ff @(posedge i_clk) begin
    h2_re_r <= h1_sum_re_r - sum_last_re_r[h1_hyp];
    h2_im_r <= h1_sum_im_r - sum_last_im_r[h1_hyp];
    h2_index_r <= h1_gs_r - base_r[h1_hyp] - 1'b1;
    h2_hyp_r <= h1_hyp;
    if (h1_valid_r) begin
      sum_last_re_r[h1_hyp] <= h1_sum_re_r;
      sum_last_im_r[h1_hyp] <= h1_sum_im_r;
      if (!started_r[h1_hyp]) base_r[h1_hyp] <= h1_gs_r;
    end
  end

  // Stage 3: scale to 16 bits
  logic h3_valid_r;
  logic [HYP_W-1:0] h3_hyp_r;
  logic [SYM_INDEX_W-1:0] h3_index_r;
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
    h3_index_r <= h2_index_r;
  end

  // Select the previous symbol one stage ahead of the multiplies, to keep the
  // 16-way select out of the product stage. A hypothesis completes at most
  // once per symbol, so the entry read here is never the one written below.
  always_ff @(posedge i_clk) begin
    h3_prev_re_r <= prev_re_r[h2_hyp_r];
    h3_prev_im_r <= prev_im_r[h2_hyp_r];
  end

  // Stage 4: products with the previous symbol of the same hypothesis
  logic [NUM_HYPS-1:0] has_prev_r;
  logic h4_valid_r;
  logic [HYP_W-1:0] h4_hyp_r;
  logic [SYM_INDEX_W-1:0] h4_index_r;
  product_t h4_rr_r;
  product_t h4_ii_r;
  product_t h4_ir_r;
  product_t h4_ri_r;

  always_ff @(posedge i_clk) begin
    h4_rr_r <= h3_re_r * h3_prev_re_r;
    h4_ii_r <= h3_im_r * h3_prev_im_r;
    h4_ir_r <= h3_im_r * h3_prev_re_r;
    h4_ri_r <= h3_re_r * h3_prev_im_r;
    h4_hyp_r <= h3_hyp_r;
    h4_index_r <= h3_index_r;
    if (h3_valid_r) begin
      prev_re_r[h3_hyp_r] <= h3_re_r;
      prev_im_r[h3_hyp_r] <= h3_im_r;
    end
  end

  // Stage 5: differential product, 2^-16
  logic h5_valid_r;
  logic [HYP_W-1:0] h5_hyp_r;
  logic [SYM_INDEX_W-1:0] h5_index_r;
  norm_t h5_re_r;
  norm_t h5_im_r;
  product_t h4_dre;
  product_t h4_dim;

  assign h4_dre = h4_rr_r + h4_ii_r;
  assign h4_dim = h4_ir_r - h4_ri_r;

  always_ff @(posedge i_clk) begin
    h5_re_r <= CORDIC_W'(h4_dre >>> CORDIC_W);
    h5_im_r <= CORDIC_W'(h4_dim >>> CORDIC_W);
    h5_hyp_r <= h4_hyp_r;
    h5_index_r <= h4_index_r;
  end

  // Pipeline control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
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

  assign o_request_valid = h5_valid_r && !uw_mode_r;
  assign o_request_hyp = h5_hyp_r;
  assign o_request_index = h5_index_r;
  assign o_request_re = h5_re_r;
  assign o_request_im = h5_im_r;

  // Keep the last products of every hypothesis
  logic [SYM_INDEX_W-1:0] last_index_r[NUM_HYPS];
  logic [NUM_HYPS-1:0] has_last_r;
  logic ram_we;
  logic [RAM_ADDR_W-1:0] ram_waddr;
  logic [RAM_W-1:0] ram_wdata;
  logic ram_re;
  logic [RAM_ADDR_W-1:0] ram_raddr;
  // The top bits of the 64-bit macro word are padding.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RAM_W-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ram_we = h5_valid_r;
  assign ram_waddr = {h5_hyp_r, h5_index_r[DEPTH_W-1:0]};
  assign ram_wdata = RAM_W'({h5_index_r, h5_im_r, h5_re_r});

  snf_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      has_last_r <= '0;
    end else if (h5_valid_r) begin
      has_last_r[h5_hyp_r] <= 1'b1;
    end
    if (h5_valid_r) last_index_r[h5_hyp_r] <= h5_index_r;
  end

  // Keep the winner's last index and flag in their own registers, loaded
  // with the values the selects would give next cycle, so that the buffer
  // read starts from flops instead of a 16-way select on the winner.
  logic [HYP_W-1:0] winner_sel;
  logic [SYM_INDEX_W-1:0] win_last_r;
  logic win_has_last_r;
  logic win_write;

  assign winner_sel = (i_uw_found && !uw_mode_r) ? i_uw_hyp : winner_r;
  assign win_write  = h5_valid_r && h5_hyp_r == winner_sel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      win_has_last_r <= 1'b0;
    end else begin
      win_has_last_r <= has_last_r[winner_sel] || win_write;
    end
    win_last_r <= win_write ? h5_index_r : last_index_r[winner_sel];
  end

  // Read the winner products in data symbol order
  logic [SYM_INDEX_W-1:0] want_r;
  logic [SYM_INDEX_W-1:0] read_index_r;
  logic [SYM_INDEX_W-1:0] lag;
  logic item_on;
  logic item_avail;
  logic item_lost;
  logic item_free;
  logic fetch;
  logic read_pending_r;
  logic [SYM_INDEX_W-1:0] want_next_r;

  assign lag = win_last_r - want_r;
  assign item_on = uw_mode_r && !i_item_stop && win_has_last_r;
  assign item_avail = item_on && !lag[SYM_INDEX_W-1] && (lag < SYM_INDEX_W'(DEPTH));
  assign item_lost = item_on && !lag[SYM_INDEX_W-1] && (lag >= SYM_INDEX_W'(DEPTH));
  assign item_free = (!o_item_valid || i_item_ready) && !read_pending_r;
  assign ram_raddr = {winner_r, want_r[DEPTH_W-1:0]};
  assign fetch = item_free && (item_lost || (item_avail && !(ram_we && ram_waddr == ram_raddr)));
  assign ram_re = fetch && !item_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      o_item_valid   <= 1'b0;
      o_item_lost    <= 1'b0;
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= ram_re;
      if (read_pending_r) begin
        o_item_valid <= 1'b1;
        o_item_lost  <= 1'b0;
      end else if (fetch && item_lost) begin
        o_item_valid <= 1'b1;
        o_item_lost  <= 1'b1;
      end else if (i_item_ready) begin
        o_item_valid <= 1'b0;
      end
    end
    if (read_pending_r) begin
      o_item_re <= ram_rdata[CORDIC_W-1:0];
      o_item_im <= ram_rdata[2*CORDIC_W-1:CORDIC_W];
    end else if (fetch && item_lost) begin
      o_item_re <= '0;
      o_item_im <= '0;
    end
    if (fetch) read_index_r <= want_r;
  end

  // Search state and the unique word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      searching_r <= i_rst_n && i_start;
      uw_mode_r <= 1'b0;
      command_due_r <= 1'b0;
      o_command_valid <= 1'b0;
    end else begin
      o_command_valid <= command_due_r;
      command_due_r   <= 1'b0;
      if (i_uw_found && searching_r && !uw_mode_r) begin
        uw_mode_r <= 1'b1;
        command_due_r <= 1'b1;
      end
    end
    if (i_uw_found && !uw_mode_r) begin
      winner_r <= i_uw_hyp;
      data_start_r <= i_data_start;
      first_bias_r <= i_data_start + SYM_INDEX_W'(2);
      want_r <= i_data_start;
      want_next_r <= i_data_start + 1'b1;
    end else if (fetch) begin
      want_r <= want_next_r;
      want_next_r <= want_next_r + 1'b1;
    end
  end

  // Command: data symbol m starts at chip 0 of generator symbol m
  logic [SYM_INDEX_W-1:0] winner_next;

  always_comb begin
    winner_next = next_gs_r - base_r[winner_r];
    if (next_cis_r < offset[winner_r]) winner_next = winner_next - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (command_due_r) begin
      o_command_delta <= (SF_W + 1)'(offset[winner_r]);
      o_command_offset <= -(base_r[winner_r] + data_start_r);
      o_first_index <= winner_next - first_bias_r;
    end
  end

`ifndef SYNTHESIS
  a_one_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit))
  else $error("snf_symbol_hyp: two hypotheses on one chip");

  a_winner_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_uw_found && searching_r && !uw_mode_r) |-> hyp_on[i_uw_hyp] && has_last_r[i_uw_hyp])
  else $error("snf_symbol_hyp: unique word on hypothesis %0d, which has no decision", i_uw_hyp);

  a_winner_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || restart)
      uw_mode_r |-> win_has_last_r == has_last_r[winner_r] &&
      (!win_has_last_r || win_last_r == last_index_r[winner_r]))
  else $error("snf_symbol_hyp: registered winner index differs from its select");

  a_prev_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (h2_valid_r && h3_valid_r) |-> h2_hyp_r != h3_hyp_r)
  else $error("snf_symbol_hyp: hypothesis %0d completes in two consecutive cycles", h2_hyp_r);

  a_read_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || restart)
      read_pending_r |-> ram_rdata[2*CORDIC_W+:SYM_INDEX_W] == read_index_r)
  else
    $error(
        "snf_symbol_hyp: buffer entry holds symbol %0d, wanted %0d",
        ram_rdata[2*CORDIC_W+:SYM_INDEX_W],
        read_index_r
    );

  a_ram_no_collision :
  assert property (@(posedge i_clk) (ram_we && ram_re) |-> ram_waddr != ram_raddr)
  else $error("snf_symbol_hyp: buffer read and write collide");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_request_valid, o_item_valid, o_command_valid}
  ))
  else $error("snf_symbol_hyp: unknown valid");
`endif

endmodule
