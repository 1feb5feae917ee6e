// Sunfish-DSSS symbol timing hypotheses

module snf_symbol_hyp
  import snf_pkg::*;
#(
    parameter int ACC_W = SAMPLE_W + SF_W,
    parameter int TAG_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        [   SF_W-1:0] i_sf,
    input logic                      i_dqpsk,
    input logic signed [        5:0] i_shift,
    input logic signed [ANGLE_W-1:0] i_afc_phase,
    input logic                      i_clear,
    input logic                      i_start,

    // Main finger chips
    input logic                      i_chip_valid,
    input sample_t                   i_chip,
    input logic    [       SF_W-1:0] i_chip_in_sym,
    input logic    [SYM_INDEX_W-1:0] i_sym_index,

    // Chips and state of every finger for the product buffers
    input logic    [   FINGER_W-1:0]                  i_main_finger,
    input logic    [NUM_FINGERS-1:0]                  i_finger_active,
    input logic    [NUM_FINGERS-1:0]                  i_finger_locked,
    input logic    [NUM_FINGERS-1:0]                  i_finger_valid,
    input sample_t [NUM_FINGERS-1:0]                  i_finger_chip,
    input logic    [NUM_FINGERS-1:0][       SF_W-1:0] i_finger_chip_in_sym,
    input logic    [NUM_FINGERS-1:0][SYM_INDEX_W-1:0] i_finger_sym_index,

    // Unique word found
    input logic                   i_uw_found,
    input logic [      HYP_W-1:0] i_uw_hyp,
    input logic [SYM_INDEX_W-1:0] i_data_start,

    // Nearest phase change of each hypothesis decision
    input logic             i_turn_valid,
    input logic [HYP_W-1:0] i_turn_hyp,
    input logic [TAG_W-1:0] i_turn_tag,
    input logic [      1:0] i_turn,

    // Differential products for the hypothesis decisions
    output logic                          o_request_valid,
    output logic        [      HYP_W-1:0] o_request_hyp,
    output logic        [SYM_INDEX_W-1:0] o_request_index,
    output logic signed [   CORDIC_W-1:0] o_request_re,
    output logic signed [   CORDIC_W-1:0] o_request_im,
    output logic                          o_request_own,

    // Symbol phase command and the first data symbol in progress
    output logic                          o_command_valid,
    output logic signed [         SF_W:0] o_command_delta,
    output logic signed [SYM_INDEX_W-1:0] o_command_offset,
    output logic        [SYM_INDEX_W-1:0] o_first_index,

    // Combined products of data symbols 0, 1, 2, ...
    output logic                          o_item_valid,
    output logic                          o_item_lost,
    output logic signed [   CORDIC_W-1:0] o_item_re,
    output logic signed [   CORDIC_W-1:0] o_item_im,
    output logic        [NUM_FINGERS-1:0] o_item_fingers,
    input  logic                          i_item_ready,
    input  logic                          i_item_stop
);

  localparam int DEPTH_W = 4;
  localparam int DEPTH = 1 << DEPTH_W;
  localparam int RAM_ADDR_W = HYP_W + DEPTH_W;
  localparam int QUEUE_W = 2;
  localparam int QUEUE = 1 << QUEUE_W;
  localparam int RAM_W = 64;
  localparam int PRODUCT_W = 2 * CORDIC_W;
  localparam int OFFSET_SUM_W = SF_W + HYP_W;
  localparam int Q_W = SF_W - 2;
  localparam int DELTA_W = SF_W + 2;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [CORDIC_W-1:0] norm_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // Copy SF locally to take the register field's fan-out off the count paths
  logic [SF_W-1:0] sf_r;
  logic dqpsk_r;
  logic [HYP_W-1:0] last_hyp_r;
  logic [HYP_W:0] hyps_r;
  logic [1:0] slot_shift_r;

  // Hypotheses in use, and the pending windows the fine timing keeps of each
  always_ff @(posedge i_clk) begin
    sf_r <= i_sf;
    dqpsk_r <= i_dqpsk;
    last_hyp_r <= (sf_r >= SF_W'(NUM_HYPS)) ? HYP_W'(NUM_HYPS - 1) : HYP_W'(sf_r - 1'b1);
    hyps_r <= (HYP_W + 1)'(last_hyp_r) + 1'b1;
    if (sf_r <= SF_W'(4)) slot_shift_r <= 2'd3;
    else if (sf_r <= SF_W'(8)) slot_shift_r <= 2'd2;
    else slot_shift_r <= 2'd1;
  end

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

  // Chips from the previous offset to each offset
  logic [SF_W-1:0] before_r[NUM_HYPS];

  always_ff @(posedge i_clk) begin
    before_r[0] <= sf_r - offset[last_hyp_r];
    for (int h = 1; h < NUM_HYPS; h++) before_r[h] <= offset[h] - offset[h-1];
  end

  // Search and winner state
  logic                   restart;
  logic                   searching_r;
  logic                   uw_mode_r;
  logic [      HYP_W-1:0] winner_r;
  logic [      HYP_W-1:0] source_r;
  logic                   sourced_r;
  logic                   source_load;
  logic [      HYP_W-1:0] source_next;
  logic                   step_valid;
  logic [      HYP_W-1:0] step_taken;
  logic [SYM_INDEX_W-1:0] source_first;
  logic [SYM_INDEX_W-1:0] source_first_r;
  logic [SYM_INDEX_W-1:0] data_start_r;
  logic [SYM_INDEX_W-1:0] first_bias_r;
  logic [SYM_INDEX_W-1:0] first_bias_up_r;
  logic [SYM_INDEX_W-1:0] first_bias_down_r;
  logic                   select;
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

  logic [SF_W-1:0] last_chip_r;

  always_ff @(posedge i_clk) begin
    last_chip_r <= sf_r - 1'b1;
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

  // Note a move of the main role during the search. The chips on the input
  // come from the new finger from this cycle on.
  logic [FINGER_W-1:0] main_prev_r;
  logic [FINGER_W-1:0] old_r;
  logic moved_r;
  logic move;

  assign move = searching_r && !uw_mode_r && i_main_finger != main_prev_r;

  always_ff @(posedge i_clk) begin
    main_prev_r <= i_main_finger;
    if (!i_rst_n) old_r <= '0;
    else if (move) old_r <= main_prev_r;
    if (!i_rst_n || restart) moved_r <= 1'b0;
    else if (move) moved_r <= 1'b1;
  end

  // Flag a main-finger chip whose flags do not follow the previous chip. The
  // finger stopped while its generator ran on, so the chips in between are
  // missing and the fine timing must drop the windows that span the gap. The
  // first chip after a move is flagged too, because it comes from another path.
  logic chip_jump;

  assign chip_jump = i_chip_valid && searching_r && !uw_mode_r &&
      (i_chip_in_sym != next_cis_r || i_sym_index != next_gs_r || move);

  // Stage 1: running sum and boundary match
  acc_t sum_re_r;
  acc_t sum_im_r;
  logic h1_valid_r;
  logic h1_window_r;
  logic h1_jump_r;
  logic [NUM_HYPS-1:0] h1_hit_r;
  acc_t h1_sum_re_r;
  acc_t h1_sum_im_r;
  logic [SYM_INDEX_W-1:0] h1_gs_r;
  logic [NUM_HYPS-1:0] hit;

  always_comb begin
    for (int h = 0; h < NUM_HYPS; h++) begin
      hit[h] = i_chip_valid && searching_r && hyp_on[h] && (chip_cis == offset[h]) &&
          (!uw_mode_r || !sourced_r || source_r == HYP_W'(h));
    end
  end

  // Hypothesis whose window starts on the chip, the next one round the ring
  logic [NUM_HYPS-1:0] next_hit;
  logic [NUM_HYPS-1:0] h1_next_hit_r;

  always_comb begin
    next_hit[0] = hit[last_hyp_r];
    for (int h = 1; h < NUM_HYPS; h++) next_hit[h] = hit[h-1] && hyp_on[h];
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
    h1_next_hit_r <= next_hit;
    h1_gs_r <= chip_gs;
    h1_hit_r <= hit;
    h1_jump_r <= chip_jump;
  end

  // Stage 2: symbol integral from the stored sum of the previous boundary
  acc_t sum_last_re_r[NUM_HYPS];
  acc_t sum_last_im_r[NUM_HYPS];
  logic [SYM_INDEX_W-1:0] base_r[NUM_HYPS];
  logic [SYM_INDEX_W-1:0] base_next_r[NUM_HYPS];
  logic [NUM_HYPS-1:0] based_r;
  logic [NUM_HYPS-1:0] started_r;
  logic [HYP_W-1:0] h1_hyp;
  logic h2_valid_r;
  logic [HYP_W-1:0] h2_hyp_r;
  logic [SYM_INDEX_W-1:0] h2_index_r;
  acc_t h2_re_r;
  acc_t h2_im_r;

  // Parity of the hypothesis on this chip
  logic hit_odd;

  always_comb begin
    hit_odd = 1'b0;
    for (int h = 1; h < NUM_HYPS; h += 2) hit_odd |= hit[h];
  end

  // Select with the one-hot boundary matches, to keep an encoder out of the subtracts' paths
  acc_t h1_last_re;
  acc_t h1_last_im;
  logic [SYM_INDEX_W-1:0] h1_base_next;

  always_comb begin
    h1_hyp = '0;
    h1_last_re = '0;
    h1_last_im = '0;
    h1_base_next = '0;
    for (int h = 0; h < NUM_HYPS; h++) begin
      h1_hyp |= h1_hit_r[h] ? HYP_W'(h) : '0;
      h1_last_re |= h1_hit_r[h] ? sum_last_re_r[h] : '0;
      h1_last_im |= h1_hit_r[h] ? sum_last_im_r[h] : '0;
      h1_base_next |= h1_hit_r[h] ? base_next_r[h] : '0;
    end
  end

  // The window of the next hypothesis starts on this boundary. Its
  // direction is that hypothesis's symbol so far. On an odd number of
  // hypotheses the window of hypothesis 0 holds one chip, which cannot tell a
  // boundary on its offset from a later one, so it measures nothing.
  logic [HYP_W-1:0] h1_next;
  logic w2_valid_r;
  logic w2_ok_r;
  logic [HYP_W-1:0] w2_hyp_r;
  acc_t w2_re_r;
  acc_t w2_im_r;
  logic signed [Q_W-1:0] w2_start_r;
  logic [TAG_W-1:0] w2_tag_r;
  logic w2_engine_r;

  acc_t h1_next_last_re;
  acc_t h1_next_last_im;

  always_comb begin
    h1_next = '0;
    h1_next_last_re = '0;
    h1_next_last_im = '0;
    for (int h = 0; h < NUM_HYPS; h++) begin
      h1_next |= h1_next_hit_r[h] ? HYP_W'(h) : '0;
      h1_next_last_re |= h1_next_hit_r[h] ? sum_last_re_r[h] : '0;
      h1_next_last_im |= h1_next_hit_r[h] ? sum_last_im_r[h] : '0;
    end
  end

  // Mark every hypothesis whose symbol so far spans a jump, until its next boundary
  logic [NUM_HYPS-1:0] jumped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) jumped_r <= '0;
    else if (h1_jump_r) jumped_r <= ~h1_hit_r;
    else jumped_r <= jumped_r & ~h1_hit_r;
  end

  always_ff @(posedge i_clk) begin
    w2_ok_r <= started_r[h1_next] && !jumped_r[h1_next] && !h1_jump_r &&
        !(h1_next == '0 && hyps_r[0]);
    w2_hyp_r <= h1_next;
    w2_engine_r <= !h1_hyp[0];
    w2_re_r <= h1_sum_re_r - h1_next_last_re;
    w2_im_r <= h1_sum_im_r - h1_next_last_im;
    w2_start_r <= -Q_W'(before_r[h1_next]);
    w2_tag_r <= TAG_W'(h1_gs_r + SYM_INDEX_W'(h1_next == '0) - base_r[h1_next]);
  end

  always_ff @(posedge i_clk) begin
    h2_re_r <= h1_sum_re_r - h1_last_re;
    h2_im_r <= h1_sum_im_r - h1_last_im;
    h2_index_r <= h1_gs_r - h1_base_next;
    h2_hyp_r <= h1_hyp;
    if (h1_valid_r) begin
      sum_last_re_r[h1_hyp] <= h1_sum_re_r;
      sum_last_im_r[h1_hyp] <= h1_sum_im_r;
      if (!based_r[h1_hyp]) begin
        base_r[h1_hyp] <= h1_gs_r;
        base_next_r[h1_hyp] <= h1_gs_r + 1'b1;
      end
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

  logic w3_valid_r;
  logic w3_ok_r;
  logic [HYP_W-1:0] w3_hyp_r;
  norm_t w3_re;
  norm_t w3_im;
  norm_t w3_re_r;
  norm_t w3_im_r;
  logic signed [Q_W-1:0] w3_start_r;
  logic [TAG_W-1:0] w3_tag_r;
  logic w3_engine_r;

  snf_symbol_norm #(
      .IN_W(ACC_W)
  ) u_norm_window_re (
      .i_value(w2_re_r),
      .i_shift(i_shift),
      .o_value(w3_re)
  );

  snf_symbol_norm #(
      .IN_W(ACC_W)
  ) u_norm_window_im (
      .i_value(w2_im_r),
      .i_shift(i_shift),
      .o_value(w3_im)
  );

  always_ff @(posedge i_clk) begin
    w3_ok_r <= w2_ok_r;
    w3_hyp_r <= w2_hyp_r;
    w3_re_r <= w3_re;
    w3_im_r <= w3_im;
    w3_start_r <= w2_start_r;
    w3_tag_r <= w2_tag_r;
    w3_engine_r <= w2_engine_r;
  end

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

  // Pipeline control. A move drops the symbols under way, whose products the
  // old finger's buffer unit gives as well, and starts every hypothesis again
  // on the new finger. Its symbols keep the indices of the first boundaries.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) based_r <= '0;
    else if (h1_valid_r) based_r[h1_hyp] <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      h1_valid_r  <= 1'b0;
      h1_window_r <= 1'b0;
      h2_valid_r  <= 1'b0;
      w2_valid_r  <= 1'b0;
      w3_valid_r  <= 1'b0;
      h3_valid_r  <= 1'b0;
      h4_valid_r  <= 1'b0;
      h5_valid_r  <= 1'b0;
      started_r   <= '0;
      has_prev_r  <= '0;
    end else if (move) begin
      h1_valid_r  <= |hit;
      h1_window_r <= |hit;
      h2_valid_r  <= 1'b0;
      w2_valid_r  <= h1_window_r;
      w3_valid_r  <= w2_valid_r;
      h3_valid_r  <= 1'b0;
      h4_valid_r  <= 1'b0;
      h5_valid_r  <= 1'b0;
      started_r   <= '0;
      has_prev_r  <= '0;
    end else begin
      h1_valid_r  <= |hit;
      h1_window_r <= |hit && !uw_mode_r;
      h2_valid_r  <= h1_valid_r && started_r[h1_hyp];
      w2_valid_r  <= h1_window_r;
      w3_valid_r  <= w2_valid_r;
      h3_valid_r  <= h2_valid_r;
      h4_valid_r  <= h3_valid_r && has_prev_r[h3_hyp_r];
      h5_valid_r  <= h4_valid_r;
      if (h1_valid_r) started_r[h1_hyp] <= 1'b1;
      if (h3_valid_r) has_prev_r[h3_hyp_r] <= 1'b1;
    end
  end

  // Decisions of every hypothesis in order of sym_index. After a move the old
  // finger's products fill in each hypothesis until the new finger's own reach
  // the next index, so that a word under way keeps every symbol once. A
  // product ahead of the next index is left to the old finger while it holds
  // its path, and otherwise taken with the gap, as after a jump. A new finger
  // ahead never reaches the next index, so each index the old finger fills in
  // takes the new finger's product from its buffer once that holds it.
  logic [SYM_INDEX_W-1:0] next_index_r[NUM_HYPS];
  logic [NUM_HYPS-1:0] bridge_r;
  logic own_due;
  logic own_take;
  logic own_drop;
  logic bridge_ok;
  logic h5_level_r;
  logic h5_behind_r;
  logic h5_bridge_r;

  assign bridge_ok = i_finger_locked[old_r];
  assign own_due   = h5_valid_r && !uw_mode_r;
  assign own_take  = own_due && (h5_level_r || (!h5_behind_r && !(h5_bridge_r && bridge_ok)));
  assign own_drop  = own_due && h5_behind_r;

  // Register the old finger's products, then rebase their tags on the first
  // boundary of each hypothesis
  logic [NUM_FINGERS-1:0] product_valid;
  logic [HYP_W-1:0] product_hyp[NUM_FINGERS];
  logic [SYM_INDEX_W-1:0] product_tag[NUM_FINGERS];
  logic signed [CORDIC_W-1:0] product_re[NUM_FINGERS];
  logic signed [CORDIC_W-1:0] product_im[NUM_FINGERS];
  logic b1_valid_r;
  logic [HYP_W-1:0] b1_hyp_r;
  logic [SYM_INDEX_W-1:0] b1_tag_r;
  norm_t b1_re_r;
  norm_t b1_im_r;
  logic c1_valid_r;
  logic c1_read_r;
  logic [HYP_W-1:0] c1_hyp_r;
  logic [SYM_INDEX_W-1:0] c1_tag_r;
  norm_t c1_re_r;
  norm_t c1_im_r;
  logic [NUM_FINGERS-1:0] c1_held;
  logic c1_new;
  logic b2_valid_r;
  logic [HYP_W-1:0] b2_hyp_r;
  logic [SYM_INDEX_W-1:0] b2_index_r;
  norm_t b2_re_r;
  norm_t b2_im_r;
  logic bridge_take;
  logic bridge_read;
  logic [RAM_W-1:0] buffer_rdata[NUM_FINGERS];
  logic ram_re;
  logic [NUM_FINGERS-1:0] buffer_written;
  norm_t buffer_re[NUM_FINGERS];
  norm_t buffer_im[NUM_FINGERS];
  logic [SYM_INDEX_W-1:0] buffer_tag[NUM_FINGERS];

  // Unpack the buffer words
  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      buffer_re[f]  = buffer_rdata[f][CORDIC_W-1:0];
      buffer_im[f]  = buffer_rdata[f][2*CORDIC_W-1:CORDIC_W];
      buffer_tag[f] = buffer_rdata[f][2*CORDIC_W+:SYM_INDEX_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      b1_valid_r <= 1'b0;
      c1_valid_r <= 1'b0;
      c1_read_r  <= 1'b0;
      b2_valid_r <= 1'b0;
    end else begin
      b1_valid_r <= moved_r && !uw_mode_r && product_valid[old_r] && i_main_finger != old_r;
      c1_valid_r <= b1_valid_r;
      c1_read_r  <= bridge_read && ram_re;
      b2_valid_r <= c1_valid_r && based_r[c1_hyp_r] && bridge_r[c1_hyp_r];
    end
    b1_hyp_r <= product_hyp[old_r];
    b1_tag_r <= product_tag[old_r];
    b1_re_r  <= product_re[old_r];
    b1_im_r  <= product_im[old_r];
    c1_hyp_r <= b1_hyp_r;
    c1_tag_r <= b1_tag_r;
    c1_re_r  <= b1_re_r;
    c1_im_r  <= b1_im_r;
  end

  // Look up the same symbol in every buffer, and take the main finger's
  // product when its buffer holds it
  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      c1_held[f] = buffer_written[f] && buffer_tag[f] == c1_tag_r;
    end
  end

  assign c1_new = c1_read_r && c1_held[i_main_finger];

  always_ff @(posedge i_clk) begin
    b2_hyp_r   <= c1_hyp_r;
    b2_index_r <= c1_tag_r - base_next_r[c1_hyp_r];
    b2_re_r    <= c1_new ? buffer_re[i_main_finger] : c1_re_r;
    b2_im_r    <= c1_new ? buffer_im[i_main_finger] : c1_im_r;
  end

  assign bridge_take = b2_valid_r && !uw_mode_r && bridge_r[b2_hyp_r] && bridge_ok &&
      b2_index_r == next_index_r[b2_hyp_r] && !(own_take && h5_hyp_r == b2_hyp_r);

  // Compare the next own decision with the next index a stage early, to keep
  // the subtract off the request outputs. An old finger's decision taken in
  // this cycle moves the next index under it, so the gap past that decision
  // is formed too and picked late. The own decision leaving in this cycle
  // never has the same hypothesis, because a hypothesis never completes in two
  // consecutive cycles, and a move or restart empties the stage between.
  logic [SYM_INDEX_W-1:0] gap_kept;
  logic [SYM_INDEX_W-1:0] gap_bridged;
  logic bridge_same;

  assign gap_kept = h4_index_r - next_index_r[h4_hyp_r];
  assign gap_bridged = h4_index_r + ~b2_index_r;
  assign bridge_same = bridge_take && b2_hyp_r == h4_hyp_r;

  always_ff @(posedge i_clk) begin
    if (bridge_same) begin
      h5_level_r  <= gap_bridged == '0;
      h5_behind_r <= gap_bridged[SYM_INDEX_W-1];
    end else begin
      h5_level_r  <= gap_kept == '0;
      h5_behind_r <= gap_kept[SYM_INDEX_W-1];
    end
    h5_bridge_r <= bridge_r[h4_hyp_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      bridge_r <= '0;
      for (int h = 0; h < NUM_HYPS; h++) next_index_r[h] <= SYM_INDEX_W'(1);
    end else begin
      if (bridge_take) next_index_r[b2_hyp_r] <= b2_index_r + 1'b1;
      if (own_take || own_drop) bridge_r[h5_hyp_r] <= 1'b0;
      if (own_take) next_index_r[h5_hyp_r] <= h5_index_r + 1'b1;
      if (move) bridge_r <= '1;
    end
  end

  // Queue a decision that meets another in the same cycle. Each finger gives at
  // most one product per chip, and chips come at most every other cycle, so
  // the queue stays short and the order of each hypothesis holds.
  localparam int ASK_QUEUE = 4;
  localparam int ASK_QUEUE_W = $clog2(ASK_QUEUE);

  typedef struct packed {
    logic [HYP_W-1:0]       hyp;
    logic [SYM_INDEX_W-1:0] index;
    norm_t                  re;
    norm_t                  im;
    logic                   own;
  } ask_t;

  ask_t ask_queue_r[ASK_QUEUE];
  logic [ASK_QUEUE_W-1:0] ask_head_r;
  logic [ASK_QUEUE_W-1:0] ask_tail_r;
  logic [ASK_QUEUE_W:0] ask_count_r;
  ask_t own_ask;
  ask_t bridge_ask;
  ask_t ask_out;
  logic ask_pending;
  logic [1:0] ask_push;
  ask_t ask_first;

  assign own_ask = '{hyp: h5_hyp_r, index: h5_index_r, re: h5_re_r, im: h5_im_r, own: 1'b1};
  assign bridge_ask = '{hyp: b2_hyp_r, index: b2_index_r, re: b2_re_r, im: b2_im_r, own: 1'b0};
  assign ask_pending = ask_count_r != '0;

  always_comb begin
    if (ask_pending) begin
      ask_out   = ask_queue_r[ask_head_r];
      ask_push  = 2'(own_take) + 2'(bridge_take);
      ask_first = own_take ? own_ask : bridge_ask;
    end else begin
      ask_out   = own_take ? own_ask : bridge_ask;
      ask_push  = 2'(own_take && bridge_take);
      ask_first = bridge_ask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      ask_head_r  <= '0;
      ask_tail_r  <= '0;
      ask_count_r <= '0;
    end else begin
      ask_head_r  <= ask_head_r + ASK_QUEUE_W'(ask_pending);
      ask_tail_r  <= ask_tail_r + ASK_QUEUE_W'(ask_push);
      ask_count_r <= ask_count_r + (ASK_QUEUE_W + 1)'(ask_push) - (ASK_QUEUE_W + 1)'(ask_pending);
    end
    if (ask_push != '0) ask_queue_r[ask_tail_r] <= ask_first;
    if (ask_push == 2'd2) ask_queue_r[ask_tail_r+1'b1] <= bridge_ask;
  end

  assign o_request_valid = ask_pending || own_take || bridge_take;
  assign o_request_hyp = ask_out.hyp;
  assign o_request_index = ask_out.index;
  assign o_request_re = ask_out.re;
  assign o_request_im = ask_out.im;
  assign o_request_own = ask_out.own;

  // Product buffers of every finger
  logic [NUM_FINGERS-1:0] buffer_write;
  logic [RAM_ADDR_W-1:0] buffer_waddr[NUM_FINGERS];
  logic [NUM_FINGERS-1:0] buffer_has_last;
  logic [SYM_INDEX_W-1:0] buffer_last[NUM_FINGERS];
  logic [RAM_ADDR_W-1:0] ram_raddr;

  // Move the source onto the aligned frame once every chip carries the
  // command's flags, after the wait of the finger integrators. Its own
  // boundary can lie up to SF/16 chips after the aligned one, which would
  // hold the last data symbol past the guard time.
  localparam int FRAME_WAIT = 32;
  localparam int FRAME_WAIT_W = $clog2(FRAME_WAIT + 1);

  logic [FRAME_WAIT_W-1:0] frame_wait_r;
  logic [SYM_INDEX_W-1:0] frame_bias_r;
  logic [SF_W-1:0] source_offset_r;
  logic framed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) frame_wait_r <= '0;
    else if (o_command_valid) frame_wait_r <= FRAME_WAIT_W'(1);
    else if (frame_wait_r != '0 && frame_wait_r != FRAME_WAIT_W'(FRAME_WAIT))
      frame_wait_r <= frame_wait_r + 1'b1;
    if (source_load) source_first_r <= source_first;
    frame_bias_r <= source_first_r - 1'b1;
    source_offset_r <= offset[source_r];
  end

  assign framed = frame_wait_r == FRAME_WAIT_W'(FRAME_WAIT) && sourced_r && uw_mode_r;

  for (genvar f = 0; f < NUM_FINGERS; f++) begin : g_buffer
    snf_symbol_hyp_finger #(
        .ACC_W  (ACC_W),
        .DEPTH_W(DEPTH_W),
        .RAM_W  (RAM_W)
    ) u_buffer (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_sf             (sf_r),
        .i_shift          (i_shift),
        .i_offset         (offset),
        .i_hyp_on         (hyp_on),
        .i_restart        (restart),
        .i_searching      (searching_r),
        .i_uw_mode        (uw_mode_r),
        .i_main           (i_main_finger == FINGER_W'(f)),
        .i_active         (i_finger_active[f]),
        .i_locked         (i_finger_locked[f]),
        .i_chip_valid     (i_finger_valid[f]),
        .i_chip           (i_finger_chip[f]),
        .i_chip_in_sym    (i_finger_chip_in_sym[f]),
        .i_sym_index      (i_finger_sym_index[f]),
        .i_sourced        (sourced_r),
        .i_source         (source_r),
        .i_source_next    (source_next),
        .i_source_offset  (source_offset_r),
        .i_framed         (framed),
        .i_frame_bias     (frame_bias_r),
        .i_read           (ram_re),
        .i_read_addr      (ram_raddr),
        .o_read_data      (buffer_rdata[f]),
        .o_read_written   (buffer_written[f]),
        .o_write_due      (buffer_write[f]),
        .o_write_addr     (buffer_waddr[f]),
        .o_source_has_last(buffer_has_last[f]),
        .o_source_last    (buffer_last[f]),
        .o_product_valid  (product_valid[f]),
        .o_product_hyp    (product_hyp[f]),
        .o_product_tag    (product_tag[f]),
        .o_product_re     (product_re[f]),
        .o_product_im     (product_im[f])
    );
  end

  // Read the buffer from the hypothesis nearest the aligned boundary. The
  // winner can lie up to half a symbol from it when unique-word correlations
  // are equal, and its products then mix two symbols.
  // Start the read as soon as the taken hypothesis and its first symbol are known, before the
  // command, because a short burst at a small SF has its data in the buffer by then.
  assign source_load = step_valid && !sourced_r;
  assign source_next = step_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) sourced_r <= 1'b0;
    else if (source_load) sourced_r <= 1'b1;
    if (source_load) source_r <= source_next;
  end

  // Read a symbol once the main finger has passed it and every other finger
  // in lock has too. A finger that lags by half the buffer is no longer
  // waited for, so that its absence cannot cost the main finger's products.
  logic [SYM_INDEX_W-1:0] want_r;
  (* keep *) logic [SYM_INDEX_W-1:0] want_up;
  logic [SYM_INDEX_W-1:0] finger_lag[NUM_FINGERS];
  logic [NUM_FINGERS-1:0] behind;
  logic [NUM_FINGERS-1:0] kept;
  logic [NUM_FINGERS-1:0] past_half;
  logic [NUM_FINGERS-1:0] waiting;
  logic reading_r;
  logic [NUM_FINGERS-1:0] collide;
  logic item_on;
  logic item_avail;
  logic item_lost;
  logic item_credit;
  logic fetch;
  logic [QUEUE_W:0] outstanding_r;
  logic item_pop;
  logic read_ok_r;
  logic [FINGER_W-1:0] main_r;

  // Read the wanted word in every cycle ahead of the decision to take it, so
  // that the RAM enable and address come from flops. The word read in one
  // cycle is taken in the next if it is still the wanted one. A read is left
  // out while a finger may write the same word, because the RAM forbids it.
  assign ram_raddr = source_load ? {source_next, source_first[DEPTH_W-1:0]} :
      reading_r ? {source_r, want_r[DEPTH_W-1:0]} : {b1_hyp_r, b1_tag_r[DEPTH_W-1:0]};

  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      collide[f] = buffer_write[f] && buffer_waddr[f] == ram_raddr;
    end
  end

  // Read for the bridge during the search, when the port is otherwise idle
  assign bridge_read = b1_valid_r && !uw_mode_r && !reading_r && !source_load;
  assign ram_re = (source_load || (reading_r && !i_item_stop) || bridge_read) && collide == '0;

  // Copy the read state for the read decision
  // The search flags load the hypothesis logic of every finger, and their
  // buffer trees are too slow for the read decision.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) reading_r <= 1'b0;
    else reading_r <= (uw_mode_r || select) && (sourced_r || source_load);
  end

  // Take the word read in the last cycle, or give up a symbol that the main
  // finger has overwritten. The lag of every finger is formed before the
  // main finger is selected, to keep the select off the subtracts.
  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      finger_lag[f] = buffer_last[f] - want_r;
      behind[f] = finger_lag[f][SYM_INDEX_W-1];
      kept[f] = finger_lag[f] < SYM_INDEX_W'(DEPTH);
      past_half[f] = finger_lag[f] >= SYM_INDEX_W'(DEPTH / 2);
      waiting[f] = i_main_finger != FINGER_W'(f) && i_finger_locked[f] && buffer_has_last[f] &&
          behind[f];
    end
  end

  assign item_on = reading_r && !i_item_stop && buffer_has_last[i_main_finger];
  assign item_avail = item_on && !behind[i_main_finger] && kept[i_main_finger] &&
      (waiting == '0 || past_half[i_main_finger]);
  assign item_lost = item_on && !behind[i_main_finger] && !kept[i_main_finger];
  // Keep the increment as a net of its own, so that ABC cannot fold the fetch
  // into its carry chain and the fetch only selects the next index
  assign want_up = want_r + 1'b1;

  assign item_pop = o_item_valid && i_item_ready;
  assign item_credit = outstanding_r < (QUEUE_W + 1)'(QUEUE);
  assign fetch = item_credit && (item_lost || (item_avail && read_ok_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      outstanding_r <= '0;
      read_ok_r <= 1'b0;
    end else begin
      outstanding_r <= outstanding_r + (QUEUE_W + 1)'(fetch) - (QUEUE_W + 1)'(item_pop);
      read_ok_r <= ram_re && !fetch;
    end
  end

  // Register the words of every finger, and which of them hold the symbol
  localparam int TOTAL_W = CORDIC_W + 2;

  logic r2_valid_r;
  logic r2_lost_r;
  logic [NUM_FINGERS-1:0] r2_match_r;
  logic [SYM_INDEX_W-1:0] r2_word_tag_r[NUM_FINGERS];
  logic [SYM_INDEX_W-1:0] r2_tag_r;
  norm_t r2_re_r[NUM_FINGERS];
  norm_t r2_im_r[NUM_FINGERS];
  logic [NUM_FINGERS-1:0] r2_fingers;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) r2_valid_r <= 1'b0;
    else r2_valid_r <= fetch;
    r2_lost_r <= item_lost;
    r2_tag_r  <= want_r;
    main_r    <= i_main_finger;
    for (int f = 0; f < NUM_FINGERS; f++) begin
      r2_re_r[f] <= buffer_re[f];
      r2_im_r[f] <= buffer_im[f];
      r2_word_tag_r[f] <= buffer_tag[f];
      r2_match_r[f] <= buffer_written[f] && buffer_tag[f] == want_r;
    end
  end

  assign r2_fingers = r2_lost_r ? '0 : r2_match_r;

  // Sum over the fingers whose word holds the symbol, with equal weights
  logic r4_valid_r;
  logic r4_lost_r;
  logic [NUM_FINGERS-1:0] r4_fingers_r;
  logic signed [TOTAL_W-1:0] r4_re_r;
  logic signed [TOTAL_W-1:0] r4_im_r;
  logic signed [TOTAL_W-1:0] r2_keep_re[NUM_FINGERS];
  logic signed [TOTAL_W-1:0] r2_keep_im[NUM_FINGERS];

  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      r2_keep_re[f] = r2_fingers[f] ? TOTAL_W'(r2_re_r[f]) : '0;
      r2_keep_im[f] = r2_fingers[f] ? TOTAL_W'(r2_im_r[f]) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) r4_valid_r <= 1'b0;
    else r4_valid_r <= r2_valid_r;
    r4_lost_r <= r2_lost_r;
    r4_fingers_r <= r2_fingers;
    r4_re_r <= r2_keep_re[0] + r2_keep_re[1] + r2_keep_re[2] + r2_keep_re[3];
    r4_im_r <= r2_keep_im[0] + r2_keep_im[1] + r2_keep_im[2] + r2_keep_im[3];
  end

  // Fit the sum into 16 bits as the combiner does
  logic  r4_fits;
  norm_t r4_out_re;
  norm_t r4_out_im;

  assign r4_fits = (r4_re_r >= -TOTAL_W'(32768)) && (r4_re_r <= TOTAL_W'(32767)) &&
      (r4_im_r >= -TOTAL_W'(32768)) && (r4_im_r <= TOTAL_W'(32767));
  assign r4_out_re = r4_lost_r ? '0 : r4_fits ? CORDIC_W'(r4_re_r) : CORDIC_W'(r4_re_r >>> 2);
  assign r4_out_im = r4_lost_r ? '0 : r4_fits ? CORDIC_W'(r4_im_r) : CORDIC_W'(r4_im_r >>> 2);

  // Queue the symbols. A symbol passes straight on when the queue is empty.
  norm_t queue_re_r[QUEUE];
  norm_t queue_im_r[QUEUE];
  logic [NUM_FINGERS-1:0] queue_fingers_r[QUEUE];
  logic [QUEUE-1:0] queue_lost_r;
  logic [QUEUE_W-1:0] queue_head_r;
  logic [QUEUE_W-1:0] queue_tail_r;
  logic [QUEUE_W:0] queue_count_r;
  logic queue_empty;
  logic queue_push;
  logic queue_pop;

  assign queue_empty = queue_count_r == '0;
  assign queue_pop   = item_pop && !queue_empty;
  assign queue_push  = r4_valid_r && !(item_pop && queue_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      if (queue_push) queue_tail_r <= queue_tail_r + 1'b1;
      if (queue_pop) queue_head_r <= queue_head_r + 1'b1;
      queue_count_r <= queue_count_r + (QUEUE_W + 1)'(queue_push) - (QUEUE_W + 1)'(queue_pop);
    end
    if (queue_push) begin
      queue_re_r[queue_tail_r] <= r4_out_re;
      queue_im_r[queue_tail_r] <= r4_out_im;
      queue_fingers_r[queue_tail_r] <= r4_fingers_r;
      queue_lost_r[queue_tail_r] <= r4_lost_r;
    end
  end

  assign o_item_valid = !queue_empty || r4_valid_r;
  assign o_item_lost = queue_empty ? r4_lost_r : queue_lost_r[queue_head_r];
  assign o_item_re = queue_empty ? r4_out_re : queue_re_r[queue_head_r];
  assign o_item_im = queue_empty ? r4_out_im : queue_im_r[queue_head_r];
  assign o_item_fingers = queue_empty ? r4_fingers_r : queue_fingers_r[queue_head_r];

  // Search state and the unique word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      searching_r <= i_rst_n && i_start;
      uw_mode_r <= 1'b0;
      o_command_valid <= 1'b0;
    end else begin
      o_command_valid <= command_due_r;
      if (select) uw_mode_r <= 1'b1;
    end
    if (i_uw_found && !uw_mode_r) begin
      winner_r <= i_uw_hyp;
      data_start_r <= i_data_start;
      first_bias_r <= i_data_start + SYM_INDEX_W'(2);
      first_bias_up_r <= i_data_start + SYM_INDEX_W'(3);
      first_bias_down_r <= i_data_start + SYM_INDEX_W'(1);
    end
    if (source_load) want_r <= source_first;
    else if (fetch) want_r <= want_up;
  end

  // Fine boundary of the winner
  logic estimate_valid;
  logic signed [Q_W-1:0] estimate;
  logic estimate_measured;
  logic scan_r;
  logic [HYP_W-1:0] scan_hyp_r;
  logic scan_ask;
  logic [HYP_W-1:0] scan_ask_hyp;
  logic [HYP_W-1:0] estimate_hyp_r;

  assign select = i_uw_found && searching_r && !uw_mode_r;

  snf_symbol_fine #(
      .Q_W(Q_W)
  ) u_fine (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_restart          (restart),
      .i_slot_shift       (slot_shift_r),
      .i_dqpsk            (dqpsk_r),
      .i_shift            (i_shift),
      .i_afc_phase        (i_afc_phase),
      .i_chip_valid       (i_chip_valid),
      .i_chip             (i_chip),
      .i_chip_jump        (chip_jump),
      .i_hit              (|hit && !uw_mode_r),
      .i_hit_odd          (hit_odd),
      .i_window_valid     (w3_valid_r),
      .i_window_ok        (w3_ok_r),
      .i_window_hyp       (w3_hyp_r),
      .i_window_re        (w3_re_r),
      .i_window_im        (w3_im_r),
      .i_window_start     (w3_start_r),
      .i_window_tag       (w3_tag_r),
      .i_window_engine    (w3_engine_r),
      .i_turn_valid       (i_turn_valid),
      .i_turn_hyp         (i_turn_hyp),
      .i_turn_tag         (i_turn_tag),
      .i_turn             (i_turn),
      .i_hold             (select || uw_mode_r),
      .i_select           (scan_ask),
      .i_select_hyp       (scan_ask_hyp),
      .o_estimate_valid   (estimate_valid),
      .o_estimate         (estimate),
      .o_estimate_measured(estimate_measured)
  );

  // Command: data symbol m starts at chip 0 of generator symbol m, placed
  // on the fine boundary. A boundary past the end of the winner's count
  // moves to the next generator symbol, one index lower.
  logic [SYM_INDEX_W-1:0] base_win_r;
  logic [SYM_INDEX_W-1:0] index_bias_r;
  logic [SYM_INDEX_W-1:0] index_bias_up_r;
  logic [SYM_INDEX_W-1:0] index_bias_down_r;
  logic [SYM_INDEX_W-1:0] offset_sum_win_r;
  logic signed [DELTA_W-1:0] delta_r;
  logic signed [DELTA_W-1:0] delta_sf_r;
  logic wrap_r;
  logic before_delta;
  logic after_period;
  logic signed [DELTA_W-1:0] sf_signed;

  // Compare the boundary with SF as signed numbers, as it can be negative
  assign sf_signed = $signed(DELTA_W'(sf_r));

  // Step search over the estimates of all hypotheses. The burst unit can take
  // a hypothesis up to half a symbol from the boundary, where its own
  // measurements point both ways, but the estimates of the others turn from
  // later to earlier at the boundary.
  logic signed [Q_W-1:0] est_r[NUM_HYPS];
  logic [NUM_HYPS-1:0] measured_r;
  logic signed [Q_W-1:0] est_in[NUM_HYPS];
  logic collected;

  // Ask for the estimate of every hypothesis in use, the first in the cycle
  // of uw_found. The histories are held from that cycle on, so the first
  // estimate is the one a cycle later would give.
  assign scan_ask = select || scan_r;
  assign scan_ask_hyp = scan_r ? scan_hyp_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) scan_r <= 1'b0;
    else if (select) scan_r <= 1'b1;
    else if (scan_hyp_r == last_hyp_r) scan_r <= 1'b0;
    if (select) scan_hyp_r <= HYP_W'(1);
    else if (scan_r) scan_hyp_r <= scan_hyp_r + 1'b1;
    if (select) estimate_hyp_r <= '0;
    else if (estimate_valid) estimate_hyp_r <= estimate_hyp_r + 1'b1;
    if (estimate_valid) begin
      est_r[estimate_hyp_r] <= estimate;
      measured_r[estimate_hyp_r] <= estimate_measured;
    end
  end

  // Take the last estimate as it arrives
  assign collected = estimate_valid && estimate_hyp_r == last_hyp_r;

  always_comb begin
    for (int h = 0; h < NUM_HYPS; h++) begin
      est_in[h] = (estimate_valid && estimate_hyp_r == HYP_W'(h)) ? estimate : est_r[h];
    end
  end

  // Score every step from h to h + 1 by the four estimates either side, or
  // by fewer below SF 8, so that the two sides never share a hypothesis
  localparam int SCORE_W = Q_W + 4;
  localparam int SIDE_W = Q_W + 2;
  localparam int RING_W = HYP_W + 1;
  localparam int GROUP = 4;
  localparam int GROUPS = NUM_HYPS / GROUP;

  typedef enum logic [1:0] {
    SIDE_TWO   = 2'd0,
    SIDE_THREE = 2'd1,
    SIDE_FOUR  = 2'd2
  } side_e;

  side_e side_mode_r;
  logic [RING_W-1:0] side_count_r;
  logic [RING_W-1:0] half_r;
  logic small_r;
  logic [HYP_W-1:0] prev1_r[NUM_HYPS];
  logic [HYP_W-1:0] prev2_r[NUM_HYPS];
  logic [HYP_W-1:0] prev3_r[NUM_HYPS];
  logic [HYP_W-1:0] next_r[NUM_HYPS];
  logic [RING_W-1:0] reach_sum_r[NUM_HYPS];
  logic [HYP_W-1:0] reach_r[NUM_HYPS];
  logic [RING_W-1:0] wrapped_r[NUM_HYPS];

  // Neighbours of every hypothesis round the ring of those in use
  always_ff @(posedge i_clk) begin
    if (hyps_r >= RING_W'(8)) begin
      side_mode_r  <= SIDE_FOUR;
      side_count_r <= RING_W'(4);
    end else if (hyps_r >= RING_W'(6)) begin
      side_mode_r  <= SIDE_THREE;
      side_count_r <= RING_W'(3);
    end else begin
      side_mode_r  <= SIDE_TWO;
      side_count_r <= RING_W'(2);
    end
    half_r  <= hyps_r >> 1;
    small_r <= hyps_r <= RING_W'(GROUP);
    for (int h = 0; h < NUM_HYPS; h++) begin
      prev1_r[h] <= (h == 0) ? last_hyp_r : HYP_W'(h - 1);
      if (h >= 2) prev2_r[h] <= HYP_W'(h - 2);
      else prev2_r[h] <= last_hyp_r - HYP_W'(1 - h);
      if (h >= 3) prev3_r[h] <= HYP_W'(h - 3);
      else prev3_r[h] <= last_hyp_r - HYP_W'(2 - h);
      next_r[h] <= (HYP_W'(h) == last_hyp_r) ? '0 : HYP_W'(h + 1);
      reach_sum_r[h] <= RING_W'(h) + side_count_r;
      reach_r[h] <= (reach_sum_r[h] >= hyps_r) ? HYP_W'(reach_sum_r[h] - hyps_r) :
          HYP_W'(reach_sum_r[h]);
      wrapped_r[h] <= RING_W'(h) + hyps_r;
    end
  end

  // Place of every hypothesis against the winner: hypotheses from the winner
  // counted round the ring, the short way's distance, and the wrap of a step
  // up to half the hypotheses later or earlier
  logic [RING_W-1:0] ahead_r[NUM_HYPS];
  logic [HYP_W-1:0] distance_r[NUM_HYPS];
  logic signed [1:0] wrap_of_r[NUM_HYPS];
  logic signed [DELTA_W-1:0] base_of_r[NUM_HYPS];
  logic signed [DELTA_W-1:0] base_up_r[NUM_HYPS];
  logic signed [DELTA_W-1:0] base_down_r[NUM_HYPS];

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < NUM_HYPS; h++) begin
      if (HYP_W'(h) < winner_r) ahead_r[h] <= wrapped_r[h] - RING_W'(winner_r);
      else ahead_r[h] <= RING_W'(h) - RING_W'(winner_r);
      base_up_r[h]   <= $signed(DELTA_W'(offset[h])) + sf_signed;
      base_down_r[h] <= $signed(DELTA_W'(offset[h])) - sf_signed;

      distance_r[h]  <= (ahead_r[h] > half_r) ? HYP_W'(hyps_r - ahead_r[h]) : HYP_W'(ahead_r[h]);
      if (ahead_r[h] != '0 && ahead_r[h] <= half_r && HYP_W'(h) < winner_r) begin
        wrap_of_r[h] <= 2'sd1;
        base_of_r[h] <= base_up_r[h];
      end else if (ahead_r[h] > half_r && HYP_W'(h) > winner_r) begin
        wrap_of_r[h] <= -2'sd1;
        base_of_r[h] <= base_down_r[h];
      end else begin
        wrap_of_r[h] <= 2'sd0;
        base_of_r[h] <= $signed(DELTA_W'(offset[h]));
      end
    end
  end

  // Sums of each side, sizes of the estimates, and the boundary each
  // hypothesis would give
  logic side_valid_r;
  logic signed [SIDE_W-1:0] side_r[NUM_HYPS];
  logic [Q_W-1:0] size_r[NUM_HYPS];
  logic signed [DELTA_W-1:0] raw_of_r[NUM_HYPS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) side_valid_r <= 1'b0;
    else side_valid_r <= collected;
    for (int h = 0; h < NUM_HYPS; h++) begin
      case (side_mode_r)
        SIDE_FOUR:
        side_r[h] <= SIDE_W'(est_in[h]) + SIDE_W'(est_in[prev1_r[h]]) +
            SIDE_W'(est_in[prev2_r[h]]) + SIDE_W'(est_in[prev3_r[h]]);
        SIDE_THREE:
        side_r[h] <= SIDE_W'(est_in[h]) + SIDE_W'(est_in[prev1_r[h]]) + SIDE_W'(est_in[prev2_r[h]]);
        default: side_r[h] <= SIDE_W'(est_in[h]) + SIDE_W'(est_in[prev1_r[h]]);
      endcase
      size_r[h]   <= est_in[h][Q_W-1] ? -est_in[h] : est_in[h];
      raw_of_r[h] <= base_of_r[h] + DELTA_W'(est_in[h]);
    end
  end

  // Score the steps. Take the side of each step with a measurement, or else
  // the smaller estimate.
  logic score_valid_r;
  logic signed [SCORE_W-1:0] score_r[NUM_HYPS];
  logic [HYP_W-1:0] leaf_taken_r[NUM_HYPS];
  logic signed [1:0] leaf_wrap_r[NUM_HYPS];
  logic signed [DELTA_W-1:0] leaf_raw_r[NUM_HYPS];
  logic [NUM_HYPS-1:0] prefer_next;

  always_comb begin
    for (int h = 0; h < NUM_HYPS; h++) begin
      if (measured_r[h] != measured_r[next_r[h]]) prefer_next[h] = !measured_r[h];
      else prefer_next[h] = size_r[next_r[h]] < size_r[h];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) score_valid_r <= 1'b0;
    else score_valid_r <= side_valid_r;
    for (int h = 0; h < NUM_HYPS; h++) begin
      // Keep the hypotheses out of use below every real score
      if (HYP_W'(h) > last_hyp_r) score_r[h] <= {1'b1, {(SCORE_W - 1) {1'b0}}};
      else score_r[h] <= SCORE_W'(side_r[h]) - SCORE_W'(side_r[reach_r[h]]);
      if (prefer_next[h]) begin
        leaf_taken_r[h] <= next_r[h];
        leaf_wrap_r[h]  <= wrap_of_r[next_r[h]];
        leaf_raw_r[h]   <= raw_of_r[next_r[h]];
      end else begin
        leaf_taken_r[h] <= HYP_W'(h);
        leaf_wrap_r[h]  <= wrap_of_r[h];
        leaf_raw_r[h]   <= raw_of_r[h];
      end
    end
  end

  // Take the largest score, and on equal scores the step nearer the winner,
  // then the lower hypothesis. Each level picks one of four.
  typedef struct packed {
    logic signed [SCORE_W-1:0] score;
    logic [HYP_W-1:0]          distance;
    logic [HYP_W-1:0]          taken;
    logic signed [1:0]         wrap;
    logic signed [DELTA_W-1:0] raw;
  } step_t;

  function automatic logic beats(
      logic signed [SCORE_W-1:0] lower_score, logic [HYP_W-1:0] lower_distance,
      logic signed [SCORE_W-1:0] higher_score, logic [HYP_W-1:0] higher_distance);
    return lower_score > higher_score ||
        (lower_score == higher_score && lower_distance <= higher_distance);
  endfunction

  // Pick the best of four steps in index order, from all six comparisons at once
  function automatic logic [1:0] pick(logic signed [GROUP-1:0][SCORE_W-1:0] score,
                                      logic [GROUP-1:0][HYP_W-1:0] distance);
    logic ab, ac, ad, bc, bd, cd;
    ab = beats(score[0], distance[0], score[1], distance[1]);
    ac = beats(score[0], distance[0], score[2], distance[2]);
    ad = beats(score[0], distance[0], score[3], distance[3]);
    bc = beats(score[1], distance[1], score[2], distance[2]);
    bd = beats(score[1], distance[1], score[3], distance[3]);
    cd = beats(score[2], distance[2], score[3], distance[3]);
    if (ab && ac && ad) return 2'd0;
    if (!ab && bc && bd) return 2'd1;
    if (!ac && !bc && cd) return 2'd2;
    return 2'd3;
  endfunction

  step_t leaf[NUM_HYPS];
  step_t group_r[GROUPS];
  logic [HYP_W-1:0] best_taken_r;
  logic signed [1:0] best_wrap_r;
  logic signed [DELTA_W-1:0] best_raw_r;
  logic [1:0] best_group;
  logic group_valid_r;
  logic best_valid_r;
  logic signed [1:0] step_wrap;
  logic signed [DELTA_W-1:0] step_raw;
  logic signed [GROUPS-1:0][GROUP-1:0][SCORE_W-1:0] leaf_score;
  logic [GROUPS-1:0][GROUP-1:0][HYP_W-1:0] leaf_distance;
  logic signed [GROUPS-1:0][SCORE_W-1:0] group_score;
  logic [GROUPS-1:0][HYP_W-1:0] group_distance;

  always_comb begin
    for (int h = 0; h < NUM_HYPS; h++) begin
      leaf[h] = '{
          score: score_r[h],
          distance: distance_r[h],
          taken: leaf_taken_r[h],
          wrap: leaf_wrap_r[h],
          raw: leaf_raw_r[h]
      };
      leaf_score[h/GROUP][h%GROUP] = score_r[h];
      leaf_distance[h/GROUP][h%GROUP] = distance_r[h];
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_score[g] = group_r[g].score;
      group_distance[g] = group_r[g].distance;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      group_valid_r <= 1'b0;
      best_valid_r  <= 1'b0;
    end else begin
      group_valid_r <= score_valid_r;
      best_valid_r  <= group_valid_r;
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_r[g] <= leaf[GROUP*g+int'(pick(leaf_score[g], leaf_distance[g]))];
    end
    best_taken_r <= group_r[best_group].taken;
    best_wrap_r  <= group_r[best_group].wrap;
    best_raw_r   <= group_r[best_group].raw;
  end

  assign best_group = pick(group_score, group_distance);

  // Up to four hypotheses in use all lie in the first group
  assign step_valid = small_r ? group_valid_r : best_valid_r;
  assign step_taken = small_r ? group_r[0].taken : best_taken_r;
  assign step_wrap  = small_r ? group_r[0].wrap : best_wrap_r;
  assign step_raw   = small_r ? group_r[0].raw : best_raw_r;

  // Symbol index of the boundary chip that ends data symbol 0 on the taken
  // hypothesis, one generator symbol later or earlier when the step wraps
  logic [SYM_INDEX_W-1:0] first_down_r;
  logic [SYM_INDEX_W-1:0] first_plain_r;
  logic [SYM_INDEX_W-1:0] first_up_r;

  always_ff @(posedge i_clk) begin
    base_win_r <= base_r[winner_r];
    offset_sum_win_r <= base_win_r + data_start_r;
    index_bias_r <= base_win_r + first_bias_r;
    index_bias_up_r <= base_win_r + first_bias_up_r;
    index_bias_down_r <= base_win_r + first_bias_down_r;
    first_down_r <= offset_sum_win_r;
    first_plain_r <= offset_sum_win_r + SYM_INDEX_W'(1);
    first_up_r <= offset_sum_win_r + SYM_INDEX_W'(2);
  end

  always_comb begin
    case (step_wrap)
      2'sd1:   source_first = first_up_r;
      -2'sd1:  source_first = first_down_r;
      default: source_first = first_plain_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) command_due_r <= 1'b0;
    else command_due_r <= step_valid;
    delta_sf_r <= step_raw + sf_signed;
    wrap_r <= step_raw >= sf_signed;
    delta_r <= (step_raw >= sf_signed) ? step_raw - sf_signed : step_raw;
  end

  // Index of the data symbol in progress for each side of the boundary
  logic [SYM_INDEX_W-1:0] first_index_plain;
  logic [SYM_INDEX_W-1:0] first_index_before;
  logic [SYM_INDEX_W-1:0] first_index_after;

  assign before_delta = $signed({2'b00, next_cis_r}) < delta_r;
  assign after_period = $signed({2'b00, next_cis_r}) >= delta_sf_r;
  assign first_index_plain = next_gs_r - index_bias_r;
  assign first_index_before = next_gs_r - index_bias_up_r;
  assign first_index_after = next_gs_r - index_bias_down_r;

  always_ff @(posedge i_clk) begin
    if (command_due_r) begin
      o_command_delta  <= (SF_W + 1)'(delta_r);
      o_command_offset <= ~offset_sum_win_r + (wrap_r ? '0 : SYM_INDEX_W'(1));
      if (before_delta) o_first_index <= first_index_before;
      else if (after_period) o_first_index <= first_index_after;
      else o_first_index <= first_index_plain;
    end
  end

`ifndef SYNTHESIS
  a_one_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit))
  else $error("snf_symbol_hyp: two hypotheses on one chip");

  a_winner_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_uw_found && searching_r && !uw_mode_r) |-> hyp_on[i_uw_hyp] &&
      next_index_r[i_uw_hyp] != SYM_INDEX_W'(1))
  else $error("snf_symbol_hyp: unique word on hypothesis %0d, which has no decision", i_uw_hyp);

  a_source_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || restart) sourced_r |-> uw_mode_r)
  else $error("snf_symbol_hyp: buffer source set outside the unique word");

  a_prev_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (h2_valid_r && h3_valid_r) |-> h2_hyp_r != h3_hyp_r)
  else $error("snf_symbol_hyp: hypothesis %0d completes in two consecutive cycles", h2_hyp_r);

  a_decision_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (h4_valid_r && h5_valid_r) |-> h4_hyp_r != h5_hyp_r)
  else $error("snf_symbol_hyp: hypothesis %0d decides in two consecutive cycles", h4_hyp_r);

  a_request_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || restart)
      ask_count_r + (ASK_QUEUE_W + 1)'(ask_push) <= (ASK_QUEUE_W + 1)'(ASK_QUEUE) + (ASK_QUEUE_W + 1)'(ask_pending))
  else $error("snf_symbol_hyp: decision queue overflows");

  a_read_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || restart)
      (r2_valid_r && !r2_lost_r && !moved_r) |-> r2_match_r[main_r])
  else
    $error(
        "snf_symbol_hyp: main buffer entry holds symbol %0d, wanted %0d",
        r2_word_tag_r[main_r],
        r2_tag_r
    );

  a_read_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reading_r == (uw_mode_r && sourced_r))
  else $error("snf_symbol_hyp: read state copy differs from the search flags");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || restart)
      queue_count_r <= (QUEUE_W + 1)'(QUEUE) && queue_count_r <= outstanding_r)
  else $error("snf_symbol_hyp: product queue holds %0d symbols", queue_count_r);

  a_estimate_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || restart) estimate_valid |-> uw_mode_r)
  else $error("snf_symbol_hyp: estimate outside the step search");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_request_valid, o_item_valid, o_command_valid}
  ))
  else $error("snf_symbol_hyp: unknown valid");
`endif

endmodule
