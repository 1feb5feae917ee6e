// Sunfish-DSSS deskew buffer and differential combiner

module snf_symbol_deskew
  import snf_pkg::*;
#(
    parameter int TAU_W   = 16,
    parameter int RECIP_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_clear,
    input logic       i_agree_enable,
    input logic [3:0] i_stl_shift,
    input logic [4:0] i_sf_log2,

    // Start of combining
    input logic                   i_load,
    input logic [SYM_INDEX_W-1:0] i_first_index,

    // Finger events
    input logic [NUM_FINGERS-1:0]                  i_event_valid,
    input logic [NUM_FINGERS-1:0][SYM_INDEX_W-1:0] i_event_index,
    input logic [NUM_FINGERS-1:0]                  i_event_d_ok,
    input logic [NUM_FINGERS-1:0]                  i_event_contrib,
    input logic [NUM_FINGERS-1:0][   CORDIC_W-1:0] i_event_re,
    input logic [NUM_FINGERS-1:0][   CORDIC_W-1:0] i_event_im,
    input logic [NUM_FINGERS-1:0]                  i_event_t_ok,
    input logic [NUM_FINGERS-1:0][ 2*CORDIC_W-1:0] i_event_error,
    input logic [NUM_FINGERS-1:0][ 2*CORDIC_W-2:0] i_event_energy,
    input logic [NUM_FINGERS-1:0][   CORDIC_W-1:0] i_event_power,
    input logic [NUM_FINGERS-1:0]                  i_active,
    input logic [NUM_FINGERS-1:0]                  i_locked,
    input logic [   FINGER_W-1:0]                  i_main_finger,

    // Sequencer side
    input  logic [SYM_INDEX_W-1:0] i_next_index,
    input  logic                   i_emit,
    output logic [SYM_INDEX_W-1:0] o_floor_index,
    output logic [SYM_INDEX_W-1:0] o_high_index,
    output logic                   o_main_valid,
    output logic [SYM_INDEX_W-1:0] o_main_index,

    // Oldest combined symbol
    output logic                          o_head_valid,
    output logic                          o_head_ready,
    output logic        [SYM_INDEX_W-1:0] o_head_index,
    output logic        [NUM_FINGERS-1:0] o_head_fingers,
    output logic signed [   CORDIC_W-1:0] o_head_re,
    output logic signed [   CORDIC_W-1:0] o_head_im,
    output logic                          o_head_tau_ok,
    output logic signed [      TAU_W-1:0] o_head_tau,
    output logic        [    RECIP_W-1:0] o_head_recip,
    input  logic                          i_pop
);

  localparam int ENTRIES_W = 5;
  localparam int ENTRIES = 1 << ENTRIES_W;
  localparam int SLOTS_W = 3;
  localparam int SLOTS = 1 << SLOTS_W;
  localparam int JUMP_MIN = 16;
  localparam int ERROR_W = 2 * CORDIC_W;
  localparam int ENERGY_W = 2 * CORDIC_W - 1;
  localparam int COLUMN_W = 2 * CORDIC_W + ERROR_W + ENERGY_W + 2;
  localparam int DROP_BIT = 2 * CORDIC_W + ERROR_W + ENERGY_W;
  localparam int SUM_W = CORDIC_W + 2;
  localparam int ERROR_SUM_W = ERROR_W + 2;
  localparam int ENERGY_SUM_W = ENERGY_W + 2;
  localparam int FRACTION_W = 8;
  localparam int SHIFT_W = 7;
  localparam int WIDE_W = ERROR_SUM_W + 24;
  localparam logic signed [TAU_W-1:0] TAU_MAX = TAU_W'((1 << (TAU_W - 1)) - 1);
  localparam int MANTISSA_W = 5;
  localparam int WEIGHT_W = 4;

  // Reciprocal of the mantissa 1 + (2k + 1) / 64 at the middle of bin k, in
  // units of 2^-15, round(2^21 / (65 + 2k))
  localparam logic [RECIP_W-1:0] RECIPROCAL[1 << MANTISSA_W] = '{
      16'd32264,
      16'd31301,
      16'd30394,
      16'd29537,
      16'd28728,
      16'd27962,
      16'd27236,
      16'd26546,
      16'd25891,
      16'd25267,
      16'd24672,
      16'd24105,
      16'd23564,
      16'd23046,
      16'd22550,
      16'd22075,
      16'd21620,
      16'd21183,
      16'd20764,
      16'd20361,
      16'd19973,
      16'd19600,
      16'd19240,
      16'd18893,
      16'd18559,
      16'd18236,
      16'd17924,
      16'd17623,
      16'd17332,
      16'd17050,
      16'd16777,
      16'd16513
  };

  typedef logic [SYM_INDEX_W-1:0] index_t;

  // Index arithmetic modulo 2^20
  function automatic logic ahead_or_equal(index_t a, index_t b);
    index_t difference;
    difference = a - b;
    return !difference[SYM_INDEX_W-1];
  endfunction

  logic enabled_r;
  index_t cm_r;
  index_t hi_r;
  logic [NUM_FINGERS-1:0] joined_r;
  index_t ptr_r[NUM_FINGERS];
  logic [ENTRIES-1:0][NUM_FINGERS-1:0] contrib_r;
  logic [ENTRIES_W-1:0] cm_entry;

  assign cm_entry = cm_r[ENTRIES_W-1:0];

  // Readiness of the oldest entry
  logic [NUM_FINGERS-1:0] tracked;
  logic [NUM_FINGERS-1:0] passed;
  logic ready;
  logic behind;
  logic slot_space;
  logic consume_drop;
  logic consume_emit;
  logic consume;

  // Wait for a finger only while it is in lock, because only then can its product contribute
  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      tracked[f] = joined_r[f] && i_active[f] && i_locked[f];
      passed[f]  = !tracked[f] || ahead_or_equal(ptr_r[f], cm_r);
    end
  end

  assign ready = enabled_r && ((|tracked) ? (&passed) : ahead_or_equal(hi_r, cm_r));
  assign behind = enabled_r && !ahead_or_equal(cm_r, i_next_index);
  assign consume_drop = behind;
  assign consume_emit = ready && !behind && i_emit && slot_space;
  assign consume = consume_drop || consume_emit;

  // Drop late finger writes. When every finger has stopped and the buffer is
  // empty, jump to a finger that comes back far ahead, so that the gap is
  // erased by the sequencer instead of overflowing the buffer.
  logic [NUM_FINGERS-1:0] in_window;
  logic [NUM_FINGERS-1:0] write;
  logic [NUM_FINGERS-1:0] overflow;
  logic jump;
  index_t jump_index;

  always_comb begin
    jump = 1'b0;
    jump_index = cm_r;
    for (int f = 0; f < NUM_FINGERS; f++) begin
      index_t distance;
      distance = i_event_index[f] - cm_r;
      in_window[f] = distance < index_t'(ENTRIES);
      overflow[f] = enabled_r && i_event_valid[f] && i_event_contrib[f] && !in_window[f] &&
          !distance[SYM_INDEX_W-1];
      write[f] = enabled_r && i_event_valid[f] && i_event_contrib[f] && in_window[f] &&
          !(consume && distance == '0);
    end
    for (int f = NUM_FINGERS - 1; f >= 0; f--) begin
      index_t distance;
      distance = i_event_index[f] - cm_r;
      if (enabled_r && i_event_valid[f] && tracked == '0 && contrib_r == '0 &&
          !distance[SYM_INDEX_W-1] && distance >= index_t'(JUMP_MIN)) begin
        jump = 1'b1;
        jump_index = i_event_index[f];
      end
    end
  end

  // Combining weights
  logic [NUM_FINGERS-1:0][WEIGHT_W-1:0] weight_shift;
  logic [NUM_FINGERS-1:0] weight_drop;
  logic signed [NUM_FINGERS-1:0][CORDIC_W-1:0] weighted_re;
  logic signed [NUM_FINGERS-1:0][CORDIC_W-1:0] weighted_im;

  snf_symbol_weight #(
      .SHIFT_W(WEIGHT_W)
  ) u_weight (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_event_valid(i_event_valid),
      .i_event_power(i_event_power),
      .i_active     (i_active),
      .i_main_finger(i_main_finger),
      .o_shift      (weight_shift),
      .o_drop       (weight_drop)
  );

  // Store a dropped product whole with its drop bit, because the agreement check
  // below must also score the fingers that the sum leaves out.
  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      weighted_re[f] = $signed(i_event_re[f]) >>> weight_shift[f];
      weighted_im[f] = $signed(i_event_im[f]) >>> weight_shift[f];
    end
  end

  // Column RAMs, one per finger
  logic [NUM_FINGERS-1:0] ram_we;

  assign ram_we = jump ? '0 : write;

  logic [NUM_FINGERS-1:0][COLUMN_W-1:0] column_rdata;

  for (genvar f = 0; f < NUM_FINGERS; f++) begin : g_column
    snf_ram_1r1w #(
        .DEPTH(ENTRIES),
        .WIDTH(COLUMN_W)
    ) u_column (
        .i_clk(i_clk),
        .i_we(ram_we[f]),
        .i_waddr(i_event_index[f][ENTRIES_W-1:0]),
        .i_wdata({
          i_event_t_ok[f],
          weight_drop[f],
          i_event_energy[f],
          i_event_error[f],
          weighted_im[f],
          weighted_re[f]
        }),
        .i_wmask('1),
        .i_re(consume_emit),
        .i_raddr(cm_entry),
        .o_rdata(column_rdata[f])
    );
  end

  // Finger pointers and the highest symbol passed
  index_t high_01_r;
  index_t high_23_r;
  logic   high_01_ok_r;
  logic   high_23_ok_r;

  always_ff @(posedge i_clk) begin
    high_01_ok_r <= joined_r[0] || joined_r[1];
    high_23_ok_r <= joined_r[2] || joined_r[3];
    if (!joined_r[1] || (joined_r[0] && ahead_or_equal(ptr_r[0], ptr_r[1]))) high_01_r <= ptr_r[0];
    else high_01_r <= ptr_r[1];
    if (!joined_r[3] || (joined_r[2] && ahead_or_equal(ptr_r[2], ptr_r[3]))) high_23_r <= ptr_r[2];
    else high_23_r <= ptr_r[3];
  end

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      if (i_event_valid[f]) ptr_r[f] <= i_event_index[f];
    end
    if (i_load) begin
      cm_r <= i_first_index;
      hi_r <= i_first_index - 1'b1;
    end else begin
      if (jump) cm_r <= jump_index;
      else if (consume) cm_r <= cm_r + 1'b1;
      if (high_01_ok_r && !ahead_or_equal(
              hi_r, high_01_r
          ) && (!high_23_ok_r || ahead_or_equal(
              high_01_r, high_23_r
          ))) begin
        hi_r <= high_01_r;
      end else if (high_23_ok_r && !ahead_or_equal(hi_r, high_23_r)) begin
        hi_r <= high_23_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      enabled_r <= 1'b0;
      joined_r  <= '0;
      contrib_r <= '0;
    end else begin
      if (i_load) enabled_r <= 1'b1;
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (!i_active[f]) joined_r[f] <= 1'b0;
        else if (enabled_r && i_event_valid[f]) joined_r[f] <= 1'b1;
      end
      if (consume) contrib_r[cm_entry] <= '0;
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (ram_we[f]) contrib_r[i_event_index[f][ENTRIES_W-1:0]][f] <= 1'b1;
      end
    end
  end

  // Handover candidate from the main finger
  assign o_main_valid  = enabled_r && i_event_valid[i_main_finger] && i_event_d_ok[i_main_finger];
  assign o_main_index  = i_event_index[i_main_finger];
  assign o_floor_index = cm_r;
  assign o_high_index  = hi_r;

  // Result slots in symbol order
  logic [SLOTS_W-1:0] slot_head_r;
  logic [SLOTS_W-1:0] slot_tail_r;
  logic [SLOTS_W:0] slot_count_r;
  logic [SLOTS-1:0] slot_ready_r;
  index_t slot_index_r[SLOTS];
  logic [NUM_FINGERS-1:0] slot_fingers_r[SLOTS];
  logic signed [CORDIC_W-1:0] slot_re_r[SLOTS];
  logic signed [CORDIC_W-1:0] slot_im_r[SLOTS];
  logic slot_tau_ok_r[SLOTS];
  logic signed [TAU_W-1:0] slot_tau_r[SLOTS];
  logic [RECIP_W-1:0] slot_recip_r[SLOTS];

  assign slot_space = slot_count_r < (SLOTS_W + 1)'(SLOTS);

  // Combine stage 1: masked pair sums
  logic c1_valid_r;
  logic [SLOTS_W-1:0] c1_slot_r;
  logic [NUM_FINGERS-1:0] c1_mask_r;

  always_ff @(posedge i_clk) begin
    c1_slot_r <= slot_tail_r;
    c1_mask_r <= contrib_r[cm_entry];
  end

  // Agreement of each finger's products with the main finger's
  logic [NUM_FINGERS-1:0] agree_drop;
  logic [NUM_FINGERS-1:0][CORDIC_W-1:0] column_re;
  logic [NUM_FINGERS-1:0][CORDIC_W-1:0] column_im;

  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      column_re[f] = column_rdata[f][CORDIC_W-1:0];
      column_im[f] = column_rdata[f][2*CORDIC_W-1:CORDIC_W];
    end
  end

  snf_symbol_agree u_agree (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_enable     (i_agree_enable),
      .i_active     (i_active),
      .i_main_finger(i_main_finger),
      .i_valid      (c1_valid_r),
      .i_written    (c1_mask_r),
      .i_re         (column_re),
      .i_im         (column_im),
      .o_drop       (agree_drop)
  );

  logic signed [SUM_W-1:0] c2_re_r[2];
  logic signed [SUM_W-1:0] c2_im_r[2];
  logic signed [ERROR_SUM_W-1:0] c2_error_r[2];
  logic [ENERGY_SUM_W-1:0] c2_energy_r[2];
  logic c2_valid_r;
  logic [SLOTS_W-1:0] c2_slot_r;
  logic [NUM_FINGERS-1:0] c2_mask_r;

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      logic signed [SUM_W-1:0] re_sum;
      logic signed [SUM_W-1:0] im_sum;
      logic signed [ERROR_SUM_W-1:0] error_sum;
      logic [ENERGY_SUM_W-1:0] energy_sum;
      re_sum = '0;
      im_sum = '0;
      error_sum = '0;
      energy_sum = '0;
      for (int k = 0; k < 2; k++) begin
        int f;
        logic [COLUMN_W-1:0] column;
        f = 2 * pair + k;
        column = column_rdata[f];
        if (c1_mask_r[f]) begin
          if (!column[DROP_BIT] && !agree_drop[f]) begin
            re_sum = re_sum + SUM_W'($signed(column[CORDIC_W-1:0]));
            im_sum = im_sum + SUM_W'($signed(column[2*CORDIC_W-1:CORDIC_W]));
          end
          if (column[COLUMN_W-1]) begin
            error_sum  = error_sum + ERROR_SUM_W'($signed(column[2*CORDIC_W+:ERROR_W]));
            energy_sum = energy_sum + ENERGY_SUM_W'(column[2*CORDIC_W+ERROR_W+:ENERGY_W]);
          end
        end
      end
      c2_re_r[pair] <= re_sum;
      c2_im_r[pair] <= im_sum;
      c2_error_r[pair] <= error_sum;
      c2_energy_r[pair] <= energy_sum;
    end
    c2_slot_r <= c1_slot_r;
    c2_mask_r <= c1_mask_r;
  end

  // Combine stage 2: totals
  logic signed [SUM_W-1:0] c3_re_r;
  logic signed [SUM_W-1:0] c3_im_r;
  logic signed [ERROR_SUM_W-1:0] c3_error_r;
  logic [ENERGY_SUM_W-1:0] c3_energy_r;
  logic c3_valid_r;
  logic [SLOTS_W-1:0] c3_slot_r;
  logic [NUM_FINGERS-1:0] c3_mask_r;

  always_ff @(posedge i_clk) begin
    c3_re_r <= c2_re_r[0] + c2_re_r[1];
    c3_im_r <= c2_im_r[0] + c2_im_r[1];
    c3_error_r <= c2_error_r[0] + c2_error_r[1];
    c3_energy_r <= c2_energy_r[0] + c2_energy_r[1];
    c3_slot_r <= c2_slot_r;
    c3_mask_r <= c2_mask_r;
  end

  // Combine stage 3: fit the sum into 16 bits and size the timing error
  logic c4_valid_r;
  logic [SLOTS_W-1:0] c4_slot_r;
  logic [NUM_FINGERS-1:0] c4_mask_r;
  logic signed [CORDIC_W-1:0] c4_re_r;
  logic signed [CORDIC_W-1:0] c4_im_r;
  logic signed [ERROR_SUM_W-1:0] c4_error_r;
  logic signed [SHIFT_W-1:0] c4_shift_r;
  logic [ENERGY_SUM_W-1:0] c4_energy_r;
  logic [5:0] c4_energy_log2_r;
  logic c4_tau_ok_r;
  logic fits;
  logic [5:0] energy_log2;

  assign fits = (c3_re_r >= -SUM_W'(32768)) && (c3_re_r <= SUM_W'(32767)) &&
      (c3_im_r >= -SUM_W'(32768)) && (c3_im_r <= SUM_W'(32767));

  always_comb begin
    energy_log2 = '0;
    for (int b = 0; b < ENERGY_SUM_W; b++) begin
      if (c3_energy_r[b]) energy_log2 = 6'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fits) begin
      c4_re_r <= c3_re_r[CORDIC_W-1:0];
      c4_im_r <= c3_im_r[CORDIC_W-1:0];
    end else begin
      c4_re_r <= CORDIC_W'(c3_re_r >>> 2);
      c4_im_r <= CORDIC_W'(c3_im_r >>> 2);
    end
    c4_error_r <= c3_error_r;
    c4_shift_r <= SHIFT_W'(energy_log2) + SHIFT_W'(i_stl_shift) + SHIFT_W'(1) -
        SHIFT_W'(i_sf_log2) - SHIFT_W'(FRACTION_W);
    c4_energy_r <= c3_energy_r;
    c4_energy_log2_r <= energy_log2;
    c4_tau_ok_r <= c3_energy_r != '0;
    c4_slot_r <= c3_slot_r;
    c4_mask_r <= c3_mask_r;
  end

  // Combine stage 4: scale the timing error and look up the reciprocal of the
  // energy's mantissa
  logic c5_valid_r;
  logic [SLOTS_W-1:0] c5_slot_r;
  logic [NUM_FINGERS-1:0] c5_mask_r;
  logic signed [CORDIC_W-1:0] c5_re_r;
  logic signed [CORDIC_W-1:0] c5_im_r;
  logic signed [WIDE_W-1:0] c5_wide_r;
  logic [RECIP_W-1:0] c5_recip_r;
  logic c5_tau_ok_r;
  logic [MANTISSA_W-1:0] mantissa;

  assign mantissa = MANTISSA_W'((c4_energy_r << (6'(ENERGY_SUM_W - 1) - c4_energy_log2_r)) >>
                                (ENERGY_SUM_W - 1 - MANTISSA_W));

  always_ff @(posedge i_clk) begin
    if (c4_shift_r < 0) c5_wide_r <= WIDE_W'(c4_error_r) <<< (-c4_shift_r);
    else c5_wide_r <= WIDE_W'(c4_error_r) >>> c4_shift_r;
    c5_recip_r <= RECIPROCAL[mantissa];
    c5_re_r <= c4_re_r;
    c5_im_r <= c4_im_r;
    c5_tau_ok_r <= c4_tau_ok_r;
    c5_slot_r <= c4_slot_r;
    c5_mask_r <= c4_mask_r;
  end

  // Combine stage 5: clamp and fill the slot
  logic signed [TAU_W-1:0] tau;

  always_comb begin
    if (c5_wide_r > WIDE_W'(TAU_MAX)) tau = TAU_MAX;
    else if (c5_wide_r < -WIDE_W'(TAU_MAX)) tau = -TAU_MAX;
    else tau = c5_wide_r[TAU_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (consume_emit) begin
      slot_index_r[slot_tail_r] <= cm_r;
    end
    if (c5_valid_r) begin
      slot_fingers_r[c5_slot_r] <= c5_mask_r;
      slot_re_r[c5_slot_r] <= c5_re_r;
      slot_im_r[c5_slot_r] <= c5_im_r;
      slot_tau_ok_r[c5_slot_r] <= c5_tau_ok_r;
      slot_tau_r[c5_slot_r] <= tau;
      slot_recip_r[c5_slot_r] <= c5_recip_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      c1_valid_r   <= 1'b0;
      c2_valid_r   <= 1'b0;
      c3_valid_r   <= 1'b0;
      c4_valid_r   <= 1'b0;
      c5_valid_r   <= 1'b0;
      slot_head_r  <= '0;
      slot_tail_r  <= '0;
      slot_count_r <= '0;
      slot_ready_r <= '0;
    end else begin
      c1_valid_r <= consume_emit;
      c2_valid_r <= c1_valid_r;
      c3_valid_r <= c2_valid_r;
      c4_valid_r <= c3_valid_r;
      c5_valid_r <= c4_valid_r;
      if (consume_emit) slot_tail_r <= slot_tail_r + 1'b1;
      if (i_pop && o_head_valid) slot_head_r <= slot_head_r + 1'b1;
      slot_count_r <= slot_count_r + (SLOTS_W + 1)'(consume_emit) -
          (SLOTS_W + 1)'(i_pop && o_head_valid);
      if (c5_valid_r) slot_ready_r[c5_slot_r] <= 1'b1;
      if (i_pop && o_head_valid) slot_ready_r[slot_head_r] <= 1'b0;
    end
  end

  assign o_head_valid = slot_count_r != '0;
  assign o_head_ready = slot_ready_r[slot_head_r];
  assign o_head_index = slot_index_r[slot_head_r];
  assign o_head_fingers = slot_fingers_r[slot_head_r];
  assign o_head_re = slot_re_r[slot_head_r];
  assign o_head_im = slot_im_r[slot_head_r];
  assign o_head_tau_ok = slot_tau_ok_r[slot_head_r];
  assign o_head_tau = slot_tau_r[slot_head_r];
  assign o_head_recip = slot_recip_r[slot_head_r];

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow == '0)
  else $error("snf_symbol_deskew: symbol more than %0d ahead of symbol %0d", ENTRIES - 1, cm_r);

  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_count_r <= (SLOTS_W + 1)'(SLOTS))
  else $error("snf_symbol_deskew: result slots overflow");

  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid && o_head_ready)
  else $error("snf_symbol_deskew: pop of a result that is not ready");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_head_valid, o_main_valid, consume, jump}
  ))
  else $error("snf_symbol_deskew: unknown control");
`endif

endmodule
