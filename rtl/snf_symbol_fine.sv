// Sunfish-DSSS fine symbol timing

module snf_symbol_fine
  import snf_pkg::*;
#(
    parameter int Q_W   = SF_W - 2,
    parameter int TAG_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_restart,
    input logic              i_dqpsk,
    input logic signed [5:0] i_shift,

    // Carrier turn per symbol left in the chips, 4096 = 2 pi
    input logic signed [ANGLE_W-1:0] i_afc_phase,

    // Pending windows kept of each hypothesis, 2 to the power given
    input logic [1:0] i_slot_shift,

    // Main finger chips and the parity of the hypothesis with a boundary on the chip
    input logic    i_chip_valid,
    input sample_t i_chip,
    input logic    i_chip_jump,
    input logic    i_hit,
    input logic    i_hit_odd,

    // Direction of the symbol before the window that starts on the hit chip
    input logic                       i_window_valid,
    input logic                       i_window_ok,
    input logic        [   HYP_W-1:0] i_window_hyp,
    input logic        [   TAG_W-1:0] i_window_tag,
    input logic                       i_window_engine,
    input logic signed [CORDIC_W-1:0] i_window_re,
    input logic signed [CORDIC_W-1:0] i_window_im,
    input logic signed [     Q_W-1:0] i_window_start,

    // Nearest phase change of each hypothesis decision, after the AFC
    input logic             i_turn_valid,
    input logic [HYP_W-1:0] i_turn_hyp,
    input logic [TAG_W-1:0] i_turn_tag,
    input logic [      1:0] i_turn,

    // Estimates of the hypotheses, relative to their offsets
    input  logic                    i_hold,
    input  logic                    i_select,
    input  logic        [HYP_W-1:0] i_select_hyp,
    output logic                    o_estimate_valid,
    output logic signed [  Q_W-1:0] o_estimate,
    output logic                    o_estimate_measured
);

  localparam int DELAY = 7;
  localparam int DIR_W = 8;
  localparam int DOT_W = SAMPLE_W + DIR_W + 1;
  localparam int TERM_W = DOT_W + 1;
  localparam int METRIC_W = 32;
  localparam int ALTS = 3;
  localparam int ENGINES = 2;
  localparam int HISTORY = 8;
  localparam int GROUP = 4;
  localparam int COUNT_W = 4;
  localparam int SUM_W = Q_W + 3;
  localparam int STAGES = 5;
  localparam int TURN_W = DIRECTION_TURN_W;
  localparam int TABLE_W = DIRECTION_TABLE_W;
  localparam int ROT_W = DIR_W + TABLE_W + 1;

  typedef logic signed [Q_W-1:0] q_t;
  typedef logic signed [DIR_W-1:0] dir_t;
  typedef logic signed [METRIC_W-1:0] metric_t;

  // Shift the terms so that a window of SF/8 chips stays inside 32 bits
  logic [2:0] term_shift_r;

  always_ff @(posedge i_clk) begin
    if (i_shift > 6'sd10) term_shift_r <= 3'(i_shift - 6'sd10);
    else term_shift_r <= '0;
  end

  // Reduce the direction to 8 bits per rail
  logic             window_valid_r;
  logic             window_ok_r;
  logic [HYP_W-1:0] window_hyp_r;
  logic [TAG_W-1:0] window_tag_r;
  logic             window_engine_r;
  dir_t             window_re_r;
  dir_t             window_im_r;
  q_t               window_start_r;
  logic [      3:0] dir_shift;

  assign dir_shift = direction_shift(i_window_re, i_window_im, DIR_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) window_valid_r <= 1'b0;
    else window_valid_r <= i_window_valid;
    window_ok_r <= i_window_ok;
    window_hyp_r <= i_window_hyp;
    window_tag_r <= i_window_tag;
    window_engine_r <= i_window_engine;
    window_re_r <= DIR_W'(i_window_re >>> dir_shift);
    window_im_r <= DIR_W'(i_window_im >>> dir_shift);
    window_start_r <= i_window_start;
  end

  // Turn the direction on by 17/32 of the AFC phase, the carrier turn from
  // the middle of the partial symbol to the boundary, so that a carrier
  // offset does not pull the boundary early or late
  logic [ANGLE_W-1:0] turn_angle_r;
  logic [TURN_W-1:0] turn_step_r;
  logic signed [TABLE_W-1:0] turn_cos_r;
  logic signed [TABLE_W-1:0] turn_sin_r;

  always_ff @(posedge i_clk) begin
    turn_angle_r <= ANGLE_W'((i_afc_phase >>> 1) + (i_afc_phase >>> 5));
    turn_step_r <= TURN_W'((turn_angle_r + ANGLE_W'(1 << (ANGLE_W - TURN_W - 1))) >> (ANGLE_W - TURN_W));
    turn_sin_r <= direction_sine(turn_step_r);
    turn_cos_r <= direction_sine(turn_step_r + TURN_W'(1 << (TURN_W - 2)));
  end

  logic rotate_valid_r;
  logic rotate_ok_r;
  logic [HYP_W-1:0] rotate_hyp_r;
  logic [TAG_W-1:0] rotate_tag_r;
  logic rotate_engine_r;
  dir_t rotate_re_r;
  dir_t rotate_im_r;
  q_t rotate_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) rotate_valid_r <= 1'b0;
    else rotate_valid_r <= window_valid_r;
    rotate_ok_r <= window_ok_r;
    rotate_hyp_r <= window_hyp_r;
    rotate_tag_r <= window_tag_r;
    rotate_engine_r <= window_engine_r;
    rotate_start_r <= window_start_r;
    rotate_re_r <= DIR_W'((ROT_W'(window_re_r) * ROT_W'(turn_cos_r) -
        ROT_W'(window_im_r) * ROT_W'(turn_sin_r)) >>> TABLE_W);
    rotate_im_r <= DIR_W'((ROT_W'(window_re_r) * ROT_W'(turn_sin_r) +
        ROT_W'(window_im_r) * ROT_W'(turn_cos_r)) >>> TABLE_W);
  end

  // Delay the chips until their window's direction is known
  logic    [DELAY-1:0] line_valid_r;
  logic    [DELAY-1:0] line_jump_r;
  logic    [DELAY-1:0] line_start_r;
  logic    [DELAY-1:0] line_engine_r;
  sample_t             line_chip_r   [DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      line_valid_r <= '0;
      line_jump_r  <= '0;
      line_start_r <= '0;
    end else begin
      line_valid_r <= {line_valid_r[DELAY-2:0], i_chip_valid};
      line_jump_r  <= {line_jump_r[DELAY-2:0], i_chip_valid && i_chip_jump};
      line_start_r <= {line_start_r[DELAY-2:0], i_chip_valid && i_hit};
    end
    line_engine_r  <= {line_engine_r[DELAY-2:0], !i_hit_odd};
    line_chip_r[0] <= i_chip;
    for (int k = 1; k < DELAY; k++) line_chip_r[k] <= line_chip_r[k-1];
  end

  // Carry the jump flag along the engine stages
  logic [STAGES:1] jump_stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) jump_stage_r <= '0;
    else jump_stage_r <= {jump_stage_r[STAGES-1:1], line_jump_r[DELAY-1]};
  end

  // Collect the window results of both engines, one per cycle at most
  logic [ENGINES-1:0] result_valid;
  logic [ENGINES-1:0] result_ok;
  logic [HYP_W-1:0] result_hyp[ENGINES];
  logic [TAG_W-1:0] result_tag[ENGINES];
  q_t result_q[ENGINES][ALTS];

  // Every chip lies in one window of each parity, so one engine runs the
  // windows that start on the boundary of an even hypothesis and the other
  // those on an odd one. On an odd number of hypotheses the window of
  // hypothesis 0 lasts one chip, as the next window of its engine starts on
  // the following chip.
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    logic load;
    logic start;
    logic next_fresh_r;
    dir_t next_re_r;
    dir_t next_im_r;
    q_t next_q_r;
    logic next_ok_r;
    logic [HYP_W-1:0] next_hyp_r;
    logic [TAG_W-1:0] next_tag_r;
    dir_t dir_re_r;
    dir_t dir_im_r;

    assign load  = rotate_valid_r && rotate_engine_r == 1'(e);
    assign start = line_start_r[DELAY-2] && line_engine_r[DELAY-2] == 1'(e);

    // Hold the next window until its first chip leaves the delay line
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_restart) next_fresh_r <= 1'b0;
      else if (load) next_fresh_r <= 1'b1;
      else if (start) next_fresh_r <= 1'b0;
      if (load) begin
        next_re_r  <= rotate_re_r;
        next_im_r  <= rotate_im_r;
        next_q_r   <= rotate_start_r;
        next_ok_r  <= rotate_ok_r;
        next_hyp_r <= rotate_hyp_r;
        next_tag_r <= rotate_tag_r;
      end
      if (start) begin
        dir_re_r <= next_re_r;
        dir_im_r <= next_im_r;
      end
    end

    // Carry the new window's start, flag, hypothesis and tag with its first chip
    logic head_start_r;
    q_t head_q_r;
    logic head_ok_r;
    logic [HYP_W-1:0] head_hyp_r;
    logic [TAG_W-1:0] head_tag_r;
    logic [STAGES:1] st_valid_r;
    logic [STAGES:1] st_start_r;
    logic [STAGES:1] st_ok_r;
    q_t st_q_r[STAGES:1];
    logic [HYP_W-1:0] st_hyp_r[STAGES:1];
    logic [TAG_W-1:0] st_tag_r[STAGES:1];

    always_ff @(posedge i_clk) begin
      if (start) begin
        head_q_r   <= next_q_r;
        head_ok_r  <= next_ok_r;
        head_hyp_r <= next_hyp_r;
        head_tag_r <= next_tag_r;
      end
      head_start_r <= start;
      st_start_r <= {st_start_r[STAGES-1:1], head_start_r};
      st_ok_r <= {st_ok_r[STAGES-1:1], head_ok_r};
      st_q_r[1] <= head_q_r;
      st_hyp_r[1] <= head_hyp_r;
      st_tag_r[1] <= head_tag_r;
      for (int k = 2; k <= STAGES; k++) begin
        st_q_r[k]   <= st_q_r[k-1];
        st_hyp_r[k] <= st_hyp_r[k-1];
        st_tag_r[k] <= st_tag_r[k-1];
      end
      if (!i_rst_n || i_restart) st_valid_r <= '0;
      else st_valid_r <= {st_valid_r[STAGES-1:1], line_valid_r[DELAY-1]};
    end

    // Stage 1: chip times the conjugate direction
    logic signed [SAMPLE_W+DIR_W-1:0] s1_rr_r;
    logic signed [SAMPLE_W+DIR_W-1:0] s1_ii_r;
    logic signed [SAMPLE_W+DIR_W-1:0] s1_ir_r;
    logic signed [SAMPLE_W+DIR_W-1:0] s1_ri_r;

    always_ff @(posedge i_clk) begin
      s1_rr_r <= line_chip_r[DELAY-1].re * dir_re_r;
      s1_ii_r <= line_chip_r[DELAY-1].im * dir_im_r;
      s1_ir_r <= line_chip_r[DELAY-1].im * dir_re_r;
      s1_ri_r <= line_chip_r[DELAY-1].re * dir_im_r;
    end

    // Stage 2: real and imaginary parts
    logic signed [DOT_W-1:0] s2_a_r;
    logic signed [DOT_W-1:0] s2_b_r;

    always_ff @(posedge i_clk) begin
      s2_a_r <= DOT_W'(s1_rr_r) + DOT_W'(s1_ii_r);
      s2_b_r <= DOT_W'(s1_ir_r) - DOT_W'(s1_ri_r);
    end

    // Stage 3: one term per phase change, 180, +90 and -90 degrees
    logic signed [TERM_W-1:0] s3_term_r[ALTS];

    always_ff @(posedge i_clk) begin
      s3_term_r[0] <= TERM_W'(s2_a_r) <<< 1;
      s3_term_r[1] <= TERM_W'(s2_a_r) - TERM_W'(s2_b_r);
      s3_term_r[2] <= TERM_W'(s2_a_r) + TERM_W'(s2_b_r);
    end

    // Stage 4: scale
    logic signed [TERM_W-1:0] s4_term_r[ALTS];

    always_ff @(posedge i_clk) begin
      for (int k = 0; k < ALTS; k++) s4_term_r[k] <= s3_term_r[k] >>> term_shift_r;
    end

    // Stage 5: log-likelihood of a boundary after each chip of the window
    metric_t s5_metric_r[ALTS];
    q_t s5_q_r;

    always_ff @(posedge i_clk) begin
      if (st_valid_r[4]) begin
        for (int k = 0; k < ALTS; k++) begin
          if (st_start_r[4]) s5_metric_r[k] <= METRIC_W'(s4_term_r[k]);
          else s5_metric_r[k] <= s5_metric_r[k] + METRIC_W'(s4_term_r[k]);
        end
        s5_q_r <= (st_start_r[4] ? st_q_r[4] : s5_q_r) + 1'b1;
      end
    end

    // Stage 6: best boundary of each phase change, the window start included
    metric_t best_r[ALTS];
    q_t best_q_r[ALTS];
    logic window_on_r;
    logic broken_r;
    logic current_ok_r;
    logic [HYP_W-1:0] current_hyp_r;
    logic [TAG_W-1:0] current_tag_r;

    always_ff @(posedge i_clk) begin
      if (st_valid_r[5]) begin
        for (int k = 0; k < ALTS; k++) begin
          if (st_start_r[5]) begin
            if (s5_metric_r[k] > 0) begin
              best_r[k]   <= s5_metric_r[k];
              best_q_r[k] <= s5_q_r;
            end else begin
              best_r[k]   <= '0;
              best_q_r[k] <= st_q_r[5];
            end
          end else if (s5_metric_r[k] > best_r[k]) begin
            best_r[k]   <= s5_metric_r[k];
            best_q_r[k] <= s5_q_r;
          end
        end
      end
      if (!i_rst_n || i_restart) window_on_r <= 1'b0;
      else if (st_valid_r[5] && st_start_r[5]) window_on_r <= 1'b1;

      // Break a window that holds a jump chip
      if (st_valid_r[5] && st_start_r[5]) broken_r <= jump_stage_r[5];
      else if (jump_stage_r[5]) broken_r <= 1'b1;
      if (st_valid_r[5] && st_start_r[5]) begin
        current_ok_r  <= st_ok_r[5];
        current_hyp_r <= st_hyp_r[5];
        current_tag_r <= st_tag_r[5];
      end
    end

    // Report the finished window when the next one starts
    assign result_valid[e] = st_valid_r[5] && st_start_r[5] && window_on_r;
    assign result_ok[e] = current_ok_r && !broken_r;
    assign result_hyp[e] = current_hyp_r;
    assign result_tag[e] = current_tag_r;
    for (genvar k = 0; k < ALTS; k++) begin : g_result
      assign result_q[e][k] = best_q_r[k];
    end

`ifndef SYNTHESIS
    a_next_fresh :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart) start |-> next_fresh_r)
    else $error("snf_symbol_fine: engine %0d starts a window without its direction", e);
`endif
  end

  // Keep the last windows of every hypothesis until their decisions come,
  // two of each of 16 hypotheses, four of 8 or eight of 4, because below SF 9
  // a decision comes more than two symbols after its window at the top chip
  // rate
  localparam int PENDING_W = HYP_W + 1;
  localparam int PENDING = 1 << PENDING_W;

  function automatic logic [PENDING_W-1:0] pending_slot(logic [HYP_W-1:0] hyp, logic [2:0] low,
                                                        logic [1:0] slot_shift);
    case (slot_shift)
      2'd3: return {hyp[1:0], low};
      2'd2: return {hyp[2:0], low[1:0]};
      default: return {hyp, low[0]};
    endcase
  endfunction

  q_t pending_r[PENDING][ALTS];
  logic [PENDING-1:0] pending_ok_r;
  logic [TAG_W-1:0] pending_tag_r[PENDING];
  logic result_e;
  logic [PENDING_W-1:0] write_slot;
  logic drop_pending;

  assign result_e = result_valid[1];
  assign write_slot = pending_slot(result_hyp[result_e], result_tag[result_e][2:0], i_slot_shift);

  // Drop every window still waiting for its decision when a jump chip
  // arrives, because those decisions come from symbols that span the gap.
  // The window reported in the same cycle goes too.
  assign drop_pending = jump_stage_r[5];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || drop_pending) begin
      pending_ok_r <= '0;
    end else if (|result_valid) begin
      pending_ok_r[write_slot] <= result_ok[result_e];
    end
    if (|result_valid) begin
      pending_tag_r[write_slot] <= result_tag[result_e];
      for (int k = 0; k < ALTS; k++) pending_r[write_slot][k] <= result_q[result_e][k];
    end
  end

  // Take the measurement of a decided phase change, turn 0 being none
  logic turn_valid_r;
  logic [HYP_W-1:0] turn_hyp_r;
  logic [TAG_W-1:0] turn_tag_r;
  logic [1:0] turn_r;
  logic turn_change;
  logic [1:0] turn_alt;
  logic turn_ready;
  logic [PENDING_W-1:0] turn_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) turn_valid_r <= 1'b0;
    else turn_valid_r <= i_turn_valid;
    turn_hyp_r <= i_turn_hyp;
    turn_tag_r <= i_turn_tag;
    turn_r <= i_turn;
  end

  assign turn_slot = pending_slot(turn_hyp_r, turn_tag_r[2:0], i_slot_shift);
  assign turn_change = i_dqpsk ? turn_r != 2'd0 : turn_r == 2'd2;
  assign turn_alt = (turn_r == 2'd2) ? 2'd0 : (turn_r == 2'd1) ? 2'd1 : 2'd2;
  assign turn_ready = pending_ok_r[turn_slot];

  // Keep the last eight measurements of every hypothesis
  q_t history_r[NUM_HYPS][HISTORY];
  logic [COUNT_W-1:0] count_r[NUM_HYPS];
  logic measure;
  logic keep;
  q_t history_in;

  assign history_in = pending_r[turn_slot][turn_alt];

  assign measure = turn_valid_r && turn_change && turn_ready &&
      pending_tag_r[turn_slot] == turn_tag_r;

  // Hold the histories from uw_found on, so that every estimate of the step
  // search sees the same measurements
  assign keep = measure && !i_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      for (int h = 0; h < NUM_HYPS; h++) count_r[h] <= '0;
    end else if (keep && count_r[turn_hyp_r] != COUNT_W'(HISTORY)) begin
      count_r[turn_hyp_r] <= count_r[turn_hyp_r] + 1'b1;
    end
    if (keep) begin
      history_r[turn_hyp_r][0] <= history_in;
      for (int k = 1; k < HISTORY; k++) history_r[turn_hyp_r][k] <= history_r[turn_hyp_r][k-1];
    end
  end

  // Take the winner's estimate: the mean of the middle two of the newest
  // four and of the four before them, or of the newest four alone, or the
  // median of three, or the mean of two, or the one. Means round to the
  // nearest chip, halves up, because a floor would pull every estimate half
  // a chip early.
  logic select_r;
  logic order_r;
  logic middle_r;
  q_t pick_r[HISTORY];
  logic [COUNT_W-1:0] pick_count_r;
  q_t low_r[HISTORY/2];
  q_t high_r[HISTORY/2];
  logic signed [SUM_W-1:0] pair_r;
  q_t newest_r;
  q_t third_r;
  logic [COUNT_W-1:0] order_count_r;
  q_t middle_low_r[HISTORY/GROUP];
  q_t middle_high_r[HISTORY/GROUP];
  logic signed [SUM_W-1:0] middle_pair_r;
  q_t middle_newest_r;
  q_t median_r;
  logic [COUNT_W-1:0] middle_count_r;
  logic signed [SUM_W-1:0] middle_newer;
  logic signed [SUM_W-1:0] middle_older;

  assign middle_newer = SUM_W'(middle_low_r[0]) + SUM_W'(middle_high_r[0]);
  assign middle_older = SUM_W'(middle_low_r[1]) + SUM_W'(middle_high_r[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      select_r <= 1'b0;
      order_r <= 1'b0;
      middle_r <= 1'b0;
      o_estimate_valid <= 1'b0;
    end else begin
      select_r <= i_select;
      order_r <= select_r;
      middle_r <= order_r;
      o_estimate_valid <= middle_r;
    end

    // Pick the winner's history
    if (i_select) begin
      for (int k = 0; k < HISTORY; k++) pick_r[k] <= history_r[i_select_hyp][k];
      pick_count_r <= count_r[i_select_hyp];
    end

    // Order every pair
    for (int k = 0; k < HISTORY / 2; k++) begin
      low_r[k]  <= (pick_r[2*k] < pick_r[2*k+1]) ? pick_r[2*k] : pick_r[2*k+1];
      high_r[k] <= (pick_r[2*k] < pick_r[2*k+1]) ? pick_r[2*k+1] : pick_r[2*k];
    end
    pair_r <= SUM_W'(pick_r[0]) + SUM_W'(pick_r[1]);
    newest_r <= pick_r[0];
    third_r <= pick_r[2];
    order_count_r <= pick_count_r;

    // Keep the middle two of each group, the larger low and the smaller high
    for (int g = 0; g < HISTORY / GROUP; g++) begin
      middle_low_r[g]  <= (low_r[2*g] > low_r[2*g+1]) ? low_r[2*g] : low_r[2*g+1];
      middle_high_r[g] <= (high_r[2*g] < high_r[2*g+1]) ? high_r[2*g] : high_r[2*g+1];
    end
    middle_pair_r   <= pair_r;
    middle_newest_r <= newest_r;
    middle_count_r  <= order_count_r;

    // Clamp the third into the ordered newest pair for the median of three
    if (third_r < low_r[0]) median_r <= low_r[0];
    else if (third_r > high_r[0]) median_r <= high_r[0];
    else median_r <= third_r;

    o_estimate_measured <= middle_count_r != '0;
    if (middle_count_r >= COUNT_W'(HISTORY)) begin
      o_estimate <= Q_W'((middle_newer + middle_older + SUM_W'(2)) >>> 2);
    end else if (middle_count_r >= COUNT_W'(GROUP)) begin
      o_estimate <= Q_W'((middle_newer + SUM_W'(1)) >>> 1);
    end else if (middle_count_r == COUNT_W'(3)) begin
      o_estimate <= median_r;
    end else if (middle_count_r == COUNT_W'(2)) begin
      o_estimate <= Q_W'((middle_pair_r + SUM_W'(1)) >>> 1);
    end else if (middle_count_r == COUNT_W'(1)) begin
      o_estimate <= middle_newest_r;
    end else begin
      o_estimate <= '0;
    end
  end

`ifndef SYNTHESIS
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&result_valid))
  else $error("snf_symbol_fine: both engines report in one cycle");

  a_pending_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      (turn_valid_r && turn_change && turn_ready) |-> pending_tag_r[turn_slot] == turn_tag_r)
  else
    $error("snf_symbol_fine: window of hypothesis %0d overwritten before its decision", turn_hyp_r);
`endif

endmodule
