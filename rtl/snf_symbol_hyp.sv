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
  logic [      HYP_W-1:0] taken_r;
  logic [SYM_INDEX_W-1:0] source_first_r;
  logic [SYM_INDEX_W-1:0] data_start_r;
  logic [SYM_INDEX_W-1:0] first_bias_r;
  logic                   select;
  logic                   command_due_r;
  logic                   raw_valid_r;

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

  // Flag a main-finger chip whose flags do not follow the previous chip. The
  // finger stopped while its generator ran on, so the chips in between are
  // missing and the fine timing must drop the windows that span the gap.
  logic chip_jump;

  assign chip_jump = i_chip_valid && searching_r && !uw_mode_r &&
      (i_chip_in_sym != next_cis_r || i_sym_index != next_gs_r);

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

  always_comb begin
    h1_hyp = '0;
    for (int h = 0; h < NUM_HYPS; h++) begin
      if (h1_hit_r[h]) h1_hyp = HYP_W'(h);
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

  always_comb begin
    h1_next = '0;
    for (int h = 0; h < NUM_HYPS; h++) begin
      if (h1_next_hit_r[h]) h1_next = HYP_W'(h);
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
    w2_re_r <= h1_sum_re_r - sum_last_re_r[h1_next];
    w2_im_r <= h1_sum_im_r - sum_last_im_r[h1_next];
    w2_start_r <= -Q_W'(before_r[h1_next]);
    w2_tag_r <= TAG_W'(h1_gs_r + SYM_INDEX_W'(h1_next == '0) - base_r[h1_next]);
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

  // Pipeline control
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

  assign o_request_valid = h5_valid_r && !uw_mode_r;
  assign o_request_hyp = h5_hyp_r;
  assign o_request_index = h5_index_r;
  assign o_request_re = h5_re_r;
  assign o_request_im = h5_im_r;

  // Product buffers of every finger
  localparam int EPOCH_W = 4;

  logic [EPOCH_W-1:0] epoch_r;

  // Count the searches, so that a word left by an earlier burst never matches
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) epoch_r <= '0;
    else if (restart) epoch_r <= epoch_r + 1'b1;
  end

  logic [NUM_FINGERS-1:0] buffer_write;
  logic [RAM_ADDR_W-1:0] buffer_waddr[NUM_FINGERS];
  logic [RAM_W-1:0] buffer_rdata[NUM_FINGERS];
  logic [NUM_FINGERS-1:0] buffer_has_last;
  logic [SYM_INDEX_W-1:0] buffer_last[NUM_FINGERS];
  logic ram_re;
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
    if (source_load) frame_bias_r <= source_first_r - 1'b1;
    source_offset_r <= offset[source_r];
  end

  assign framed = frame_wait_r == FRAME_WAIT_W'(FRAME_WAIT) && sourced_r && uw_mode_r;

  for (genvar f = 0; f < NUM_FINGERS; f++) begin : g_buffer
    snf_symbol_hyp_finger #(
        .ACC_W  (ACC_W),
        .DEPTH_W(DEPTH_W),
        .RAM_W  (RAM_W),
        .EPOCH_W(EPOCH_W)
    ) u_buffer (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_sf             (sf_r),
        .i_shift          (i_shift),
        .i_offset         (offset),
        .i_hyp_on         (hyp_on),
        .i_restart        (restart),
        .i_epoch          (epoch_r),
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
        .o_write          (buffer_write[f]),
        .o_write_addr     (buffer_waddr[f]),
        .o_source_has_last(buffer_has_last[f]),
        .o_source_last    (buffer_last[f])
    );
  end

  // Read the buffer from the hypothesis nearest the aligned boundary. The
  // winner can lie up to half a symbol from it when unique-word correlations
  // are equal, and its products then mix two symbols.
  // Start the read as soon as the taken hypothesis and its first symbol are known, before the
  // command, because a short burst at a small SF has its data in the buffer by then.
  assign source_load = raw_valid_r && !sourced_r;
  assign source_next = taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) sourced_r <= 1'b0;
    else if (source_load) sourced_r <= 1'b1;
    if (source_load) source_r <= source_next;
  end

  // Read a symbol once the main finger has passed it and every other finger
  // in lock has too. A finger that lags by half the buffer is no longer
  // waited for, so that its absence cannot cost the main finger's products.
  logic [SYM_INDEX_W-1:0] want_r;
  logic [SYM_INDEX_W-1:0] want_next_r;
  logic [SYM_INDEX_W-1:0] lag;
  logic [SYM_INDEX_W-1:0] finger_lag[NUM_FINGERS];
  logic [NUM_FINGERS-1:0] waiting;
  logic [NUM_FINGERS-1:0] collide;
  logic item_on;
  logic item_avail;
  logic item_lost;
  logic item_credit;
  logic fetch;
  logic [QUEUE_W:0] outstanding_r;
  logic item_pop;

  assign lag = buffer_last[i_main_finger] - want_r;

  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      finger_lag[f] = buffer_last[f] - want_r;
      waiting[f] = i_main_finger != FINGER_W'(f) && i_finger_locked[f] && buffer_has_last[f] &&
          finger_lag[f][SYM_INDEX_W-1];
      collide[f] = buffer_write[f] && buffer_waddr[f] == ram_raddr;
    end
  end

  assign item_on = uw_mode_r && sourced_r && !i_item_stop && buffer_has_last[i_main_finger];
  assign item_avail = item_on && !lag[SYM_INDEX_W-1] && (lag < SYM_INDEX_W'(DEPTH)) &&
      (waiting == '0 || lag >= SYM_INDEX_W'(DEPTH / 2));
  assign item_lost = item_on && !lag[SYM_INDEX_W-1] && (lag >= SYM_INDEX_W'(DEPTH));
  assign item_pop = o_item_valid && i_item_ready;
  assign item_credit = outstanding_r < (QUEUE_W + 1)'(QUEUE);
  assign ram_raddr = {source_r, want_r[DEPTH_W-1:0]};
  assign fetch = item_credit && (item_lost || (item_avail && collide == '0));
  assign ram_re = fetch && !item_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) outstanding_r <= '0;
    else outstanding_r <= outstanding_r + (QUEUE_W + 1)'(fetch) - (QUEUE_W + 1)'(item_pop);
  end

  // Read cycle
  logic r1_valid_r;
  logic r1_lost_r;
  logic [SYM_INDEX_W-1:0] r1_tag_r;
  logic [FINGER_W-1:0] main_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) r1_valid_r <= 1'b0;
    else r1_valid_r <= fetch;
    r1_lost_r <= item_lost;
    r1_tag_r <= want_r;
    main_r <= i_main_finger;
  end

  // Register the words of every finger
  logic r2_valid_r;
  logic r2_lost_r;
  logic [SYM_INDEX_W-1:0] r2_tag_r;
  logic [SYM_INDEX_W-1:0] r2_word_tag_r[NUM_FINGERS];
  logic [EPOCH_W-1:0] r2_word_epoch_r[NUM_FINGERS];
  norm_t r2_re_r[NUM_FINGERS];
  norm_t r2_im_r[NUM_FINGERS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) r2_valid_r <= 1'b0;
    else r2_valid_r <= r1_valid_r;
    r2_lost_r <= r1_lost_r;
    r2_tag_r  <= r1_tag_r;
    for (int f = 0; f < NUM_FINGERS; f++) begin
      r2_re_r[f] <= buffer_rdata[f][CORDIC_W-1:0];
      r2_im_r[f] <= buffer_rdata[f][2*CORDIC_W-1:CORDIC_W];
      r2_word_tag_r[f] <= buffer_rdata[f][2*CORDIC_W+:SYM_INDEX_W];
      r2_word_epoch_r[f] <= buffer_rdata[f][2*CORDIC_W+SYM_INDEX_W+:EPOCH_W];
    end
  end

  // Keep the fingers whose word holds the symbol, and add them in pairs
  localparam int PAIR_W = CORDIC_W + 1;
  localparam int TOTAL_W = CORDIC_W + 2;

  logic r3_valid_r;
  logic r3_lost_r;
  logic [NUM_FINGERS-1:0] r3_fingers_r;
  logic signed [PAIR_W-1:0] r3_re_r[NUM_FINGERS/2];
  logic signed [PAIR_W-1:0] r3_im_r[NUM_FINGERS/2];
  logic [NUM_FINGERS-1:0] r2_match;
  norm_t r2_keep_re[NUM_FINGERS];
  norm_t r2_keep_im[NUM_FINGERS];

  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      r2_match[f]   = !r2_lost_r && r2_word_tag_r[f] == r2_tag_r && r2_word_epoch_r[f] == epoch_r;
      r2_keep_re[f] = r2_match[f] ? r2_re_r[f] : '0;
      r2_keep_im[f] = r2_match[f] ? r2_im_r[f] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) r3_valid_r <= 1'b0;
    else r3_valid_r <= r2_valid_r;
    r3_lost_r <= r2_lost_r;
    r3_fingers_r <= r2_match;
    for (int k = 0; k < NUM_FINGERS / 2; k++) begin
      r3_re_r[k] <= PAIR_W'(r2_keep_re[2*k]) + PAIR_W'(r2_keep_re[2*k+1]);
      r3_im_r[k] <= PAIR_W'(r2_keep_im[2*k]) + PAIR_W'(r2_keep_im[2*k+1]);
    end
  end

  // Sum over the fingers, with equal weights
  logic r4_valid_r;
  logic r4_lost_r;
  logic [NUM_FINGERS-1:0] r4_fingers_r;
  logic signed [TOTAL_W-1:0] r4_re_r;
  logic signed [TOTAL_W-1:0] r4_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) r4_valid_r <= 1'b0;
    else r4_valid_r <= r3_valid_r;
    r4_lost_r <= r3_lost_r;
    r4_fingers_r <= r3_fingers_r;
    r4_re_r <= TOTAL_W'(r3_re_r[0]) + TOTAL_W'(r3_re_r[1]);
    r4_im_r <= TOTAL_W'(r3_im_r[0]) + TOTAL_W'(r3_im_r[1]);
  end

  // Fit the sum into 16 bits as the combiner does, and queue the symbol
  logic  r4_fits;
  norm_t r4_out_re;
  norm_t r4_out_im;

  assign r4_fits = (r4_re_r >= -TOTAL_W'(32768)) && (r4_re_r <= TOTAL_W'(32767)) &&
      (r4_im_r >= -TOTAL_W'(32768)) && (r4_im_r <= TOTAL_W'(32767));
  assign r4_out_re = r4_fits ? CORDIC_W'(r4_re_r) : CORDIC_W'(r4_re_r >>> 2);
  assign r4_out_im = r4_fits ? CORDIC_W'(r4_im_r) : CORDIC_W'(r4_im_r >>> 2);

  norm_t queue_re_r[QUEUE];
  norm_t queue_im_r[QUEUE];
  logic [NUM_FINGERS-1:0] queue_fingers_r[QUEUE];
  logic [QUEUE-1:0] queue_lost_r;
  logic [QUEUE_W-1:0] queue_head_r;
  logic [QUEUE_W-1:0] queue_tail_r;
  logic [QUEUE_W:0] queue_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      if (r4_valid_r) queue_tail_r <= queue_tail_r + 1'b1;
      if (item_pop) queue_head_r <= queue_head_r + 1'b1;
      queue_count_r <= queue_count_r + (QUEUE_W + 1)'(r4_valid_r) - (QUEUE_W + 1)'(item_pop);
    end
    if (r4_valid_r) begin
      queue_re_r[queue_tail_r] <= r4_lost_r ? '0 : r4_out_re;
      queue_im_r[queue_tail_r] <= r4_lost_r ? '0 : r4_out_im;
      queue_fingers_r[queue_tail_r] <= r4_fingers_r;
      queue_lost_r[queue_tail_r] <= r4_lost_r;
    end
  end

  assign o_item_valid = queue_count_r != '0;
  assign o_item_lost = queue_lost_r[queue_head_r];
  assign o_item_re = queue_re_r[queue_head_r];
  assign o_item_im = queue_im_r[queue_head_r];
  assign o_item_fingers = queue_fingers_r[queue_head_r];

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
    end
    if (source_load) begin
      want_r <= source_first_r;
      want_next_r <= source_first_r + 1'b1;
    end else if (fetch) begin
      want_r <= want_next_r;
      want_next_r <= want_next_r + 1'b1;
    end
  end

  // Fine boundary of the winner
  logic estimate_valid;
  logic signed [Q_W-1:0] estimate;
  logic estimate_measured;
  logic scan_r;
  logic [HYP_W-1:0] scan_hyp_r;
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
      .i_select           (scan_r),
      .i_select_hyp       (scan_hyp_r),
      .o_estimate_valid   (estimate_valid),
      .o_estimate         (estimate),
      .o_estimate_measured(estimate_measured)
  );

  // Command: data symbol m starts at chip 0 of generator symbol m, placed
  // on the fine boundary. A boundary past the end of the winner's count
  // moves to the next generator symbol, one index lower.
  logic [SYM_INDEX_W-1:0] base_win_r;
  logic [SYM_INDEX_W-1:0] index_bias_r;
  logic [SYM_INDEX_W-1:0] offset_sum_win_r;
  logic signed [DELTA_W-1:0] raw_r;
  logic signed [DELTA_W-1:0] delta_r;
  logic signed [DELTA_W-1:0] delta_sf_r;
  logic wrap_r;
  logic before_delta;
  logic after_period;
  logic [SYM_INDEX_W-1:0] bias_pick;
  logic signed [DELTA_W-1:0] sf_signed;

  // Compare the boundary with SF as signed numbers, as it can be negative
  assign sf_signed = $signed(DELTA_W'(sf_r));

  // Step search over the estimates of all hypotheses. The burst unit can take
  // a hypothesis up to half a symbol from the boundary, where its own
  // measurements point both ways, but the estimates of the others turn from
  // later to earlier at the boundary.
  logic signed [Q_W-1:0] est_r[NUM_HYPS];
  logic [NUM_HYPS-1:0] measured_r;
  logic collected_r;

  // Ask for the estimate of every hypothesis in use
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      scan_r <= 1'b0;
      collected_r <= 1'b0;
    end else begin
      collected_r <= estimate_valid && estimate_hyp_r == last_hyp_r;
      if (select) scan_r <= 1'b1;
      else if (scan_hyp_r == last_hyp_r) scan_r <= 1'b0;
    end
    if (select) scan_hyp_r <= '0;
    else if (scan_r) scan_hyp_r <= scan_hyp_r + 1'b1;
    if (select) estimate_hyp_r <= '0;
    else if (estimate_valid) estimate_hyp_r <= estimate_hyp_r + 1'b1;
    if (estimate_valid) begin
      est_r[estimate_hyp_r] <= estimate;
      measured_r[estimate_hyp_r] <= estimate_measured;
    end
  end

  // Score every step from h to h + 1 by the four estimates either side, or
  // by fewer below SF 8, so that the two sides never share a hypothesis
  localparam int SCORE_W = Q_W + 4;
  localparam int LEVELS = HYP_W;
  localparam int RING_W = HYP_W + 1;

  typedef enum logic [1:0] {
    SIDE_TWO   = 2'd0,
    SIDE_THREE = 2'd1,
    SIDE_FOUR  = 2'd2
  } side_e;

  side_e side_mode_r;
  logic [HYP_W-1:0] prev1_r[NUM_HYPS];
  logic [HYP_W-1:0] prev2_r[NUM_HYPS];
  logic [HYP_W-1:0] reach_r[NUM_HYPS];
  logic [RING_W-1:0] reach_sum[NUM_HYPS];
  logic [RING_W-1:0] side_count;

  assign side_count = (hyps_r >= RING_W'(8)) ? RING_W'(4) :
      (hyps_r >= RING_W'(6)) ? RING_W'(3) : RING_W'(2);

  always_comb begin
    for (int h = 0; h < NUM_HYPS; h++) reach_sum[h] = RING_W'(h) + side_count;
  end

  // Neighbours of every hypothesis round the ring of those in use
  always_ff @(posedge i_clk) begin
    if (hyps_r >= RING_W'(8)) side_mode_r <= SIDE_FOUR;
    else if (hyps_r >= RING_W'(6)) side_mode_r <= SIDE_THREE;
    else side_mode_r <= SIDE_TWO;
    for (int h = 0; h < NUM_HYPS; h++) begin
      prev1_r[h] <= (h == 0) ? last_hyp_r : HYP_W'(h - 1);
      if (h >= 2) prev2_r[h] <= HYP_W'(h - 2);
      else prev2_r[h] <= last_hyp_r - HYP_W'(1 - h);
      reach_r[h] <= (reach_sum[h] >= hyps_r) ? HYP_W'(reach_sum[h] - hyps_r) : HYP_W'(reach_sum[h]);
    end
  end

  logic pair_valid_r;
  logic side_valid_r;
  logic score_valid_r;
  logic signed [Q_W:0] pair_r[NUM_HYPS];
  logic signed [Q_W+1:0] side_r[NUM_HYPS];
  logic signed [SCORE_W-1:0] score_r[NUM_HYPS];
  logic [HYP_W-1:0] distance_r[NUM_HYPS];
  logic [RING_W-1:0] ahead[NUM_HYPS];
  logic signed [Q_W+1:0] third[NUM_HYPS];

  // Hypotheses from the winner to each, counted round the ring
  always_comb begin
    for (int h = 0; h < NUM_HYPS; h++) begin
      ahead[h] = RING_W'(h) - RING_W'(winner_r);
      if (HYP_W'(h) < winner_r) ahead[h] = ahead[h] + hyps_r;
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HYPS; h++) begin
      case (side_mode_r)
        SIDE_FOUR: third[h] = (Q_W + 2)'(pair_r[prev2_r[h]]);
        SIDE_THREE: third[h] = (Q_W + 2)'(est_r[prev2_r[h]]);
        default: third[h] = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      pair_valid_r  <= 1'b0;
      side_valid_r  <= 1'b0;
      score_valid_r <= 1'b0;
    end else begin
      pair_valid_r  <= collected_r;
      side_valid_r  <= pair_valid_r;
      score_valid_r <= side_valid_r;
    end
    for (int h = 0; h < NUM_HYPS; h++) begin
      pair_r[h] <= (Q_W + 1)'(est_r[h]) + (Q_W + 1)'(est_r[prev1_r[h]]);
      side_r[h] <= (Q_W + 2)'(pair_r[h]) + third[h];

      // Keep the hypotheses out of use below every real score
      if (HYP_W'(h) > last_hyp_r) score_r[h] <= {1'b1, {(SCORE_W - 1) {1'b0}}};
      else score_r[h] <= SCORE_W'(side_r[h]) - SCORE_W'(side_r[reach_r[h]]);
      distance_r[h] <= (ahead[h] > (hyps_r >> 1)) ? HYP_W'(hyps_r - ahead[h]) : HYP_W'(ahead[h]);
    end
  end

  // Take the largest score, and on equal scores the step nearer the winner,
  // then the lower hypothesis
  logic [LEVELS-1:0] tree_valid_r;
  logic signed [SCORE_W-1:0] tree_score_r[LEVELS][NUM_HYPS/2];
  logic [HYP_W-1:0] tree_distance_r[LEVELS][NUM_HYPS/2];
  logic [HYP_W-1:0] tree_hyp_r[LEVELS][NUM_HYPS/2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) tree_valid_r <= '0;
    else tree_valid_r <= {tree_valid_r[LEVELS-2:0], score_valid_r};

    for (int k = 0; k < NUM_HYPS / 2; k++) begin
      if (score_r[2*k] > score_r[2*k+1] ||
          (score_r[2*k] == score_r[2*k+1] && distance_r[2*k] <= distance_r[2*k+1])) begin
        tree_score_r[0][k] <= score_r[2*k];
        tree_distance_r[0][k] <= distance_r[2*k];
        tree_hyp_r[0][k] <= HYP_W'(2 * k);
      end else begin
        tree_score_r[0][k] <= score_r[2*k+1];
        tree_distance_r[0][k] <= distance_r[2*k+1];
        tree_hyp_r[0][k] <= HYP_W'(2 * k + 1);
      end
    end

    for (int l = 1; l < LEVELS; l++) begin
      for (int k = 0; k < (NUM_HYPS >> (l + 1)); k++) begin
        if (tree_score_r[l-1][2*k] > tree_score_r[l-1][2*k+1] ||
            (tree_score_r[l-1][2*k] == tree_score_r[l-1][2*k+1] &&
             tree_distance_r[l-1][2*k] <= tree_distance_r[l-1][2*k+1])) begin
          tree_score_r[l][k] <= tree_score_r[l-1][2*k];
          tree_distance_r[l][k] <= tree_distance_r[l-1][2*k];
          tree_hyp_r[l][k] <= tree_hyp_r[l-1][2*k];
        end else begin
          tree_score_r[l][k] <= tree_score_r[l-1][2*k+1];
          tree_distance_r[l][k] <= tree_distance_r[l-1][2*k+1];
          tree_hyp_r[l][k] <= tree_hyp_r[l-1][2*k+1];
        end
      end
    end
  end

  // Take the side of the step with a measurement, or else the smaller estimate
  logic step_valid_r;
  logic taken_valid_r;
  logic base_valid_r;
  logic [HYP_W-1:0] step_hyp_r;
  logic [Q_W-1:0] step_size_r;
  logic [Q_W-1:0] after_size_r;
  logic step_measured_r;
  logic after_measured_r;
  logic [RING_W-1:0] taken_ahead;
  logic [HYP_W-1:0] step_next_r;
  logic signed [DELTA_W-1:0] taken_base_r;
  logic signed [Q_W-1:0] taken_estimate_r;
  logic signed [1:0] taken_wrap_r;
  logic [SYM_INDEX_W-1:0] source_gap_r;
  logic [HYP_W-1:0] best_hyp;
  logic [HYP_W-1:0] next_hyp;

  assign best_hyp = tree_hyp_r[LEVELS-1][0];
  assign next_hyp = (best_hyp == last_hyp_r) ? '0 : best_hyp + 1'b1;

  always_comb begin
    taken_ahead = RING_W'(taken_r) - RING_W'(winner_r);
    if (taken_r < winner_r) taken_ahead = taken_ahead + hyps_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      step_valid_r  <= 1'b0;
      taken_valid_r <= 1'b0;
      base_valid_r  <= 1'b0;
      raw_valid_r   <= 1'b0;
    end else begin
      step_valid_r  <= tree_valid_r[LEVELS-1];
      taken_valid_r <= step_valid_r;
      base_valid_r  <= taken_valid_r;
      raw_valid_r   <= base_valid_r;
    end

    step_hyp_r <= best_hyp;
    step_next_r <= next_hyp;
    step_size_r <= est_r[best_hyp][Q_W-1] ? -est_r[best_hyp] : est_r[best_hyp];
    after_size_r <= est_r[next_hyp][Q_W-1] ? -est_r[next_hyp] : est_r[next_hyp];
    step_measured_r <= measured_r[best_hyp];
    after_measured_r <= measured_r[next_hyp];

    if (step_measured_r != after_measured_r) begin
      taken_r <= step_measured_r ? step_hyp_r : step_next_r;
    end else begin
      taken_r <= (after_size_r < step_size_r) ? step_next_r : step_hyp_r;
    end

    // Count from the winner the short way round, up to half the hypotheses later
    if (taken_ahead != '0 && taken_ahead <= (hyps_r >> 1) && taken_r < winner_r) begin
      taken_base_r <= $signed(DELTA_W'(offset[taken_r])) + sf_signed;
      taken_wrap_r <= 2'sd1;
    end else if (taken_ahead > (hyps_r >> 1) && taken_r > winner_r) begin
      taken_base_r <= $signed(DELTA_W'(offset[taken_r])) - sf_signed;
      taken_wrap_r <= -2'sd1;
    end else begin
      taken_base_r <= $signed(DELTA_W'(offset[taken_r]));
      taken_wrap_r <= 2'sd0;
    end
    taken_estimate_r <= est_r[taken_r];

    raw_r <= taken_base_r + DELTA_W'(taken_estimate_r);
  end

  // Symbol index of the boundary chip that ends data symbol 0 on the taken
  // hypothesis, one generator symbol later or earlier when the step wraps
  always_ff @(posedge i_clk) begin
    source_gap_r   <= offset_sum_win_r + 1'b1;
    source_first_r <= source_gap_r + SYM_INDEX_W'(taken_wrap_r);
  end

  always_ff @(posedge i_clk) begin
    base_win_r <= base_r[winner_r];
    index_bias_r <= base_win_r + first_bias_r;
    offset_sum_win_r <= base_win_r + data_start_r;
    delta_sf_r <= raw_r + sf_signed;
    wrap_r <= raw_r >= sf_signed;
    delta_r <= (raw_r >= sf_signed) ? raw_r - sf_signed : raw_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) command_due_r <= 1'b0;
    else command_due_r <= raw_valid_r;
  end

  assign before_delta = $signed({2'b00, next_cis_r}) < delta_r;
  assign after_period = $signed({2'b00, next_cis_r}) >= delta_sf_r;

  always_comb begin
    bias_pick = index_bias_r;
    if (before_delta) bias_pick = index_bias_r + 1'b1;
    else if (after_period) bias_pick = index_bias_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (command_due_r) begin
      o_command_delta <= (SF_W + 1)'(delta_r);
      o_command_offset <= ~offset_sum_win_r + (wrap_r ? '0 : SYM_INDEX_W'(1));
      o_first_index <= next_gs_r - bias_pick;
    end
  end

`ifndef SYNTHESIS
  a_one_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit))
  else $error("snf_symbol_hyp: two hypotheses on one chip");

  a_winner_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_uw_found && searching_r && !uw_mode_r) |-> hyp_on[i_uw_hyp] && has_prev_r[i_uw_hyp])
  else $error("snf_symbol_hyp: unique word on hypothesis %0d, which has no decision", i_uw_hyp);

  a_source_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || restart) sourced_r |-> uw_mode_r)
  else $error("snf_symbol_hyp: buffer source set outside the unique word");

  a_prev_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (h2_valid_r && h3_valid_r) |-> h2_hyp_r != h3_hyp_r)
  else $error("snf_symbol_hyp: hypothesis %0d completes in two consecutive cycles", h2_hyp_r);

  a_read_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || restart)
      (r2_valid_r && !r2_lost_r) |-> r2_match[main_r])
  else
    $error(
        "snf_symbol_hyp: main buffer entry holds symbol %0d, wanted %0d",
        r2_word_tag_r[main_r],
        r2_tag_r
    );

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
