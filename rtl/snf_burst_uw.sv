// Unique-word correlator bank

module snf_burst_uw
  import snf_pkg::*;
#(
    localparam int CORR_W = 14,
    localparam int ERR_W  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration, static during a burst
    input logic               i_dqpsk,
    input logic [        6:0] i_uw_len,
    input logic [        6:0] i_uw_max_err,
    input logic [UW_BITS-1:0] i_uw_pattern,

    // One hypothesis decision per cycle at most
    input hyp_decision_t i_hyp,

    // Verdict per decision, in decision order
    output logic                          o_valid,
    output logic        [      HYP_W-1:0] o_hyp,
    output logic        [SYM_INDEX_W-1:0] o_sym_index,
    output logic                          o_match,
    output logic signed [     CORR_W-1:0] o_corr,
    output logic        [      ERR_W-1:0] o_errors,
    output logic        [     CORR_W-1:0] o_energy
);

  localparam int SYMBOLS = UW_MAX;
  localparam int LEVELS = $clog2(SYMBOLS);
  localparam int HALF = SYMBOLS / 2;
  localparam int BANK_W = HALF * SOFT_W;
  localparam int DEPTH = NUM_HYPS;
  localparam int LEAF_W = SOFT_W + 2;
  // Registered levels of the tree, every odd one
  localparam int DELAY = (LEVELS + 1) / 2;

  typedef struct packed {
    logic                   valid;
    logic [HYP_W-1:0]       hyp;
    logic [SYM_INDEX_W-1:0] sym_index;
  } tag_t;

  // Expected bits per window position, newest symbol at position 0
  logic [SYMBOLS-1:0] first_bits;
  logic [SYMBOLS-1:0] second_bits;
  logic [SYMBOLS-1:0] first_reversed;
  logic [SYMBOLS-1:0] second_reversed;
  logic [SYMBOLS-1:0] expect_first_r;
  logic [SYMBOLS-1:0] expect_second_r;
  logic [SYMBOLS-1:0] position_mask_r;
  logic [        6:0] shift;

  always_comb begin
    for (int i = 0; i < SYMBOLS; i++) begin
      first_bits[i]  = i_dqpsk ? i_uw_pattern[2*i] : i_uw_pattern[i];
      second_bits[i] = i_dqpsk ? i_uw_pattern[2*i+1] : 1'b0;
    end
    for (int i = 0; i < SYMBOLS; i++) begin
      first_reversed[i]  = first_bits[SYMBOLS-1-i];
      second_reversed[i] = second_bits[SYMBOLS-1-i];
    end
  end

  assign shift = 7'(SYMBOLS) - i_uw_len;

  always_ff @(posedge i_clk) begin
    expect_first_r  <= first_reversed >> shift;
    expect_second_r <= second_reversed >> shift;
    for (int j = 0; j < SYMBOLS; j++) begin
      position_mask_r[j] <= 7'(j) < i_uw_len;
    end
  end

  // Window store: four banks of 32 soft values per hypothesis
  logic          [        BANK_W-1:0] first_low_rdata;
  logic          [        BANK_W-1:0] first_high_rdata;
  logic          [        BANK_W-1:0] second_low_rdata;
  logic          [        BANK_W-1:0] second_high_rdata;
  // The oldest symbol of the old window drops out
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [SYMBOLS*SOFT_W-1:0] first_old;
  logic          [SYMBOLS*SOFT_W-1:0] second_old;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [SYMBOLS*SOFT_W-1:0] first_new;
  logic          [SYMBOLS*SOFT_W-1:0] second_new;
  logic          [SYMBOLS*SOFT_W-1:0] first_window_r;
  logic          [SYMBOLS*SOFT_W-1:0] second_window_r;
  hyp_decision_t                      decision_r;
  logic                               forward;
  logic                               forward_r;
  logic                               read;

  // Forward a window written in the same cycle as its next read
  assign forward = i_hyp.valid && decision_r.valid && (i_hyp.hyp == decision_r.hyp);
  assign read = i_hyp.valid && !forward;

  snf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(BANK_W)
  ) u_first_low (
      .i_clk  (i_clk),
      .i_we   (decision_r.valid),
      .i_waddr(decision_r.hyp),
      .i_wdata(first_new[BANK_W-1:0]),
      .i_wmask('1),
      .i_re   (read),
      .i_raddr(i_hyp.hyp),
      .o_rdata(first_low_rdata)
  );

  snf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(BANK_W)
  ) u_first_high (
      .i_clk  (i_clk),
      .i_we   (decision_r.valid),
      .i_waddr(decision_r.hyp),
      .i_wdata(first_new[2*BANK_W-1:BANK_W]),
      .i_wmask('1),
      .i_re   (read),
      .i_raddr(i_hyp.hyp),
      .o_rdata(first_high_rdata)
  );

  snf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(BANK_W)
  ) u_second_low (
      .i_clk  (i_clk),
      .i_we   (decision_r.valid),
      .i_waddr(decision_r.hyp),
      .i_wdata(second_new[BANK_W-1:0]),
      .i_wmask('1),
      .i_re   (read),
      .i_raddr(i_hyp.hyp),
      .o_rdata(second_low_rdata)
  );

  snf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(BANK_W)
  ) u_second_high (
      .i_clk  (i_clk),
      .i_we   (decision_r.valid),
      .i_waddr(decision_r.hyp),
      .i_wdata(second_new[2*BANK_W-1:BANK_W]),
      .i_wmask('1),
      .i_re   (read),
      .i_raddr(i_hyp.hyp),
      .o_rdata(second_high_rdata)
  );

  // Shift the new symbol into position 0
  assign first_old  = forward_r ? first_window_r : {first_high_rdata, first_low_rdata};
  assign second_old = forward_r ? second_window_r : {second_high_rdata, second_low_rdata};
  assign first_new  = {first_old[(SYMBOLS-1)*SOFT_W-1:0], decision_r.soft0};
  assign second_new = {second_old[(SYMBOLS-1)*SOFT_W-1:0], decision_r.soft1};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_r.valid <= 1'b0;
      forward_r        <= 1'b0;
    end else begin
      decision_r <= i_hyp;
      forward_r  <= forward;
    end
    if (decision_r.valid) begin
      first_window_r  <= first_new;
      second_window_r <= second_new;
    end
  end

  // Tags follow the sums through the tree
  tag_t [DELAY:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r[0].valid     <= decision_r.valid;
      tag_r[0].hyp       <= decision_r.hyp;
      tag_r[0].sym_index <= decision_r.sym_index;
      for (int s = 1; s <= DELAY; s++) tag_r[s] <= tag_r[s-1];
    end
  end

  // Sum the signed soft values, their magnitudes and the bit errors
  for (genvar level = 0; level <= LEVELS; level++) begin : g_tree
    localparam int COUNT = SYMBOLS >> level;
    localparam int SUM_W = LEAF_W + level;
    localparam int COUNT_W = level + 2;
    logic signed [  SUM_W-1:0] level_sum   [COUNT];
    logic        [  SUM_W-1:0] level_energy[COUNT];
    logic        [COUNT_W-1:0] level_errors[COUNT];

    // Sum two levels in each stage, the leaves and level 1 in the first. The sums are at most 14
    // bits wide.
    if (level == 0) begin : g_leaf
      always_comb begin
        for (int j = 0; j < SYMBOLS; j++) begin
          logic signed [SOFT_W:0] first_value;
          logic signed [SOFT_W:0] second_value;
          logic                   first_error;
          logic                   second_error;
          first_value  = (SOFT_W + 1)'($signed(first_window_r[j*SOFT_W+:SOFT_W]));
          second_value = (SOFT_W + 1)'($signed(second_window_r[j*SOFT_W+:SOFT_W]));
          first_error  = first_window_r[j*SOFT_W+SOFT_W-1] ^ expect_first_r[j];
          second_error = second_window_r[j*SOFT_W+SOFT_W-1] ^ expect_second_r[j];
          if (expect_first_r[j]) first_value = -first_value;
          if (expect_second_r[j]) second_value = -second_value;
          if (!position_mask_r[j]) begin
            first_value = '0;
            first_error = 1'b0;
          end
          if (!position_mask_r[j] || !i_dqpsk) begin
            second_value = '0;
            second_error = 1'b0;
          end
          level_sum[j] = SUM_W'(first_value) + SUM_W'(second_value);
          level_energy[j] = SUM_W'(first_value[SOFT_W] ? -first_value : first_value) +
              SUM_W'(second_value[SOFT_W] ? -second_value : second_value);
          level_errors[j] = COUNT_W'(first_error) + COUNT_W'(second_error);
        end
      end
    end else if (level % 2 == 1) begin : g_node
      always_ff @(posedge i_clk) begin
        for (int i = 0; i < COUNT; i++) begin
          level_sum[i] <= SUM_W'(g_tree[level-1].level_sum[2*i]) +
              SUM_W'(g_tree[level-1].level_sum[2*i+1]);
          level_energy[i] <= SUM_W'(g_tree[level-1].level_energy[2*i]) +
              SUM_W'(g_tree[level-1].level_energy[2*i+1]);
          level_errors[i] <= COUNT_W'(g_tree[level-1].level_errors[2*i]) +
              COUNT_W'(g_tree[level-1].level_errors[2*i+1]);
        end
      end
    end else begin : g_pass
      always_comb begin
        for (int i = 0; i < COUNT; i++) begin
          level_sum[i] = SUM_W'(g_tree[level-1].level_sum[2*i]) +
              SUM_W'(g_tree[level-1].level_sum[2*i+1]);
          level_energy[i] = SUM_W'(g_tree[level-1].level_energy[2*i]) +
              SUM_W'(g_tree[level-1].level_energy[2*i+1]);
          level_errors[i] = COUNT_W'(g_tree[level-1].level_errors[2*i]) +
              COUNT_W'(g_tree[level-1].level_errors[2*i+1]);
        end
      end
    end
  end

  // Compare with the allowed errors once the window is full
  logic                          valid_r;
  logic        [      HYP_W-1:0] hyp_r;
  logic        [SYM_INDEX_W-1:0] sym_index_r;
  logic                          match_r;
  logic signed [     CORR_W-1:0] corr_r;
  logic        [      ERR_W-1:0] errors_out_r;
  logic        [     CORR_W-1:0] energy_r;
  logic        [      ERR_W-1:0] total_errors;
  logic signed [     CORR_W-1:0] total_sum;
  logic        [     CORR_W-1:0] total_energy;

  assign total_errors = g_tree[LEVELS].level_errors[0];
  assign total_sum = g_tree[LEVELS].level_sum[0];
  assign total_energy = g_tree[LEVELS].level_energy[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      match_r <= 1'b0;
    end else begin
      valid_r <= tag_r[DELAY].valid;
      match_r <= tag_r[DELAY].valid && (total_errors <= ERR_W'(i_uw_max_err)) &&
          (tag_r[DELAY].sym_index >= SYM_INDEX_W'(i_uw_len));
    end
    hyp_r        <= tag_r[DELAY].hyp;
    sym_index_r  <= tag_r[DELAY].sym_index;
    corr_r       <= total_sum;
    errors_out_r <= total_errors;
    energy_r     <= total_energy;
  end

  assign o_valid     = valid_r;
  assign o_hyp       = hyp_r;
  assign o_sym_index = sym_index_r;
  assign o_match     = match_r;
  assign o_corr      = corr_r;
  assign o_errors    = errors_out_r;
  assign o_energy    = energy_r;

`ifndef SYNTHESIS
  a_uw_len_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hyp.valid |-> (i_uw_len != '0) && (i_uw_len <= 7'(UW_MAX)))
  else $error("snf_burst_uw: unique-word length %0d out of range", i_uw_len);
`endif

endmodule
