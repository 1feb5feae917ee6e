// Placement of a run on a known chip

module snf_dwell_aim
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Copied generator and the main finger's latest chip, or the acquisition generator and the
    // first chip of a result, held from i_start to o_done
    input logic                    i_start,
    input logic                    i_verify,
    input logic [CODE_PHASE_W-1:0] i_copy_phase,
    input logic [        SF_W-1:0] i_copy_chip,
    input logic [     INDEX_W-1:0] i_main_index,
    input logic [CODE_PHASE_W-1:0] i_main_phase,
    input logic [     INDEX_W-1:0] i_index,

    // Configuration
    input logic [        SF_W-1:0] i_sf,
    input logic [CODE_PHASE_W-1:0] i_period,
    input logic [             4:0] i_segments,
    input logic [      OFFSET_W:0] i_window,

    // Slew onto the symbol boundary and start of the first dwell
    output logic                    o_done,
    output logic                    o_ok,
    output logic [CODE_PHASE_W-1:0] o_slew,
    output logic                    o_jump,
    output logic [CODE_PHASE_W-1:0] o_jump_phase,
    output logic [     INDEX_W-1:0] o_start_index,

    // Start still far enough ahead for the long start
    output logic o_in_time
);

  localparam int HALF_W = INDEX_W / 2;
  localparam int ROOM_W = CODE_PHASE_W + 6;
  localparam int LONG_START = 576;
  // Samples kept in hand past the long start when the run is planned
  localparam int RUN_MARGIN = 64;
  // Samples kept in hand when the command is presented
  localparam int PRESENT_MARGIN = 8;
  localparam int SMALL_SF = 8;
  // Samples kept in hand for a jump of the acquisition generator instead of the slew: the wait for
  // the remainders, the jump of up to 128 cycles and the presentation
  localparam int JUMP_LEAD = 192;
  localparam int REM_W = CODE_PHASE_W + 1;
  localparam int REM_STEPS = REM_W;
  localparam int COUNT_W = $clog2(REM_STEPS + 1);
  // Chips added per step when a verify run is placed
  localparam int VERIFY_UNIT = 64;

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_LAG,
    STEP_WRAP,
    STEP_DIST,
    STEP_SPAN,
    STEP_ROOM,
    STEP_AGE,
    STEP_LEAD,
    STEP_MORE,
    STEP_SPARE,
    STEP_LESS,
    STEP_LESS_WRAP,
    STEP_REACH,
    STEP_LOW,
    STEP_HIGH,
    STEP_DONE
  } step_e;

  step_e                          step_r;
  logic                           done_r;
  logic                           ok_r;
  logic signed [  CODE_PHASE_W:0] lag_r;
  logic        [CODE_PHASE_W-1:0] slew_r;
  logic        [CODE_PHASE_W-1:0] unit_r;
  logic signed [      ROOM_W-1:0] gain_r;
  logic signed [      ROOM_W-1:0] dist_r;
  logic signed [      ROOM_W-1:0] room_r;
  logic signed [      ROOM_W-1:0] age_r;
  logic                           age_ok_r;
  logic                           lag_ok_r;
  logic        [        HALF_W:0] age_low_r;
  logic        [      HALF_W-1:0] age_high_r;
  logic        [      HALF_W-1:0] start_low;
  logic        [      HALF_W-1:0] start_high;
  logic signed [      ROOM_W-1:0] lead_r;
  logic        [        HALF_W:0] ahead_low_r;
  logic        [      HALF_W-1:0] ahead_high_r;
  logic        [      HALF_W-1:0] ahead_top_r;
  logic        [      HALF_W-1:0] ahead_keep_r;
  logic                           in_time_r;
  logic        [     INDEX_W-1:0] start_index;
  logic        [      OFFSET_W:0] half_window;
  logic        [            10:0] span_minus_one;

  // Jump of the acquisition generator to an earlier symbol boundary
  logic                           added_r;
  logic                           jump_r;
  logic signed [      ROOM_W-1:0] refund_r;
  logic signed [      ROOM_W-1:0] back_cost_r;
  logic signed [      ROOM_W-1:0] back_room;
  logic        [       REM_W-1:0] base_value_r;
  logic        [       REM_W-1:0] unit_value_r;
  logic        [CODE_PHASE_W-1:0] base_rem_r;
  logic        [CODE_PHASE_W-1:0] unit_rem_r;
  logic        [       REM_W-1:0] base_shift;
  logic        [       REM_W-1:0] unit_shift;
  logic        [         REM_W:0] base_less;
  logic        [         REM_W:0] unit_less;
  logic        [     COUNT_W-1:0] rem_count_r;
  logic                           rem_busy_r;
  logic signed [  CODE_PHASE_W:0] jump_phase_r;
  logic        [CODE_PHASE_W-1:0] period_r;

  // A verify run keeps every offset, a path run puts the main path on offset N/2
  assign half_window = i_verify ? '0 : i_window >> 1;
  assign span_minus_one = i_verify ? '0 : {i_segments, 6'd0} - 11'd1;
  assign {start_high, start_low} = start_index;

  // Lead of the first dwell past the main path's sample, in samples
  always_ff @(posedge i_clk) begin
    lead_r <= ROOM_W'(half_window) + ROOM_W'(LONG_START + RUN_MARGIN);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
      done_r <= 1'b0;
      ok_r   <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (step_r)
        STEP_IDLE: begin
          if (i_start) step_r <= STEP_LAG;
        end
        STEP_LAG: step_r <= STEP_WRAP;
        STEP_WRAP: step_r <= STEP_DIST;
        STEP_DIST: step_r <= STEP_SPAN;
        STEP_SPAN: step_r <= STEP_ROOM;
        STEP_ROOM: step_r <= STEP_AGE;
        STEP_AGE: step_r <= STEP_LEAD;
        STEP_LEAD: begin
          ok_r   <= age_ok_r && lag_ok_r;
          step_r <= (age_ok_r && lag_ok_r) ? STEP_MORE : STEP_DONE;
        end
        STEP_MORE: begin
          if (room_r >= 0) step_r <= (i_verify || added_r) ? STEP_REACH : STEP_SPARE;
        end
        STEP_SPARE: begin
          if (!rem_busy_r) step_r <= STEP_LESS;
        end
        STEP_LESS: step_r <= (back_room >= 0) ? STEP_LESS_WRAP : STEP_REACH;
        STEP_LESS_WRAP: step_r <= STEP_LESS;
        STEP_REACH: step_r <= STEP_LOW;
        STEP_LOW: step_r <= STEP_HIGH;
        STEP_HIGH: step_r <= STEP_DONE;
        STEP_DONE: begin
          done_r <= 1'b1;
          step_r <= STEP_IDLE;
        end
        default: step_r <= STEP_IDLE;
      endcase
    end
  end

  // Datapath, one add per step
  // The copied generator is a few chips past the main finger's latest chip, so the lag taken
  // modulo P is the true distance. Whole symbols are added until the run can start in time, each
  // step counting the slew at two chips per cycle and one sample per cycle of the loop.
  always_ff @(posedge i_clk) begin
    case (step_r)
      STEP_LAG: begin
        added_r <= 1'b0;
        jump_r  <= 1'b0;
        lag_r   <= (CODE_PHASE_W + 1)'(i_copy_phase) - (CODE_PHASE_W + 1)'(i_main_phase);
        slew_r  <= (i_verify || i_copy_chip == '0) ? '0 : CODE_PHASE_W'(i_sf - i_copy_chip);
        if (i_verify) begin
          unit_r <= CODE_PHASE_W'(VERIFY_UNIT);
        end else if (i_sf < SF_W'(SMALL_SF)) begin
          unit_r <= CODE_PHASE_W'({i_sf, 3'd0});
        end else begin
          unit_r <= CODE_PHASE_W'(i_sf);
        end
        age_low_r  <= {1'b0, i_index[HALF_W-1:0]} - {1'b0, i_main_index[HALF_W-1:0]};
        age_high_r <= i_index[INDEX_W-1:HALF_W] - i_main_index[INDEX_W-1:HALF_W];
      end
      STEP_WRAP: begin
        if (lag_r < 0) lag_r <= lag_r + (CODE_PHASE_W + 1)'(i_period);
        age_high_r <= age_high_r - HALF_W'(age_low_r[HALF_W]);
        gain_r <= ROOM_W'(unit_r) + ROOM_W'(unit_r >> 1);
        back_cost_r <= ROOM_W'({unit_r, 1'b0}) + ROOM_W'(2);
      end
      STEP_DIST: begin
        dist_r <= ROOM_W'(lag_r) + ROOM_W'(slew_r);
        gain_r <= gain_r - ROOM_W'(2);
        // Accept an age of up to 2^23 samples either way
        age_ok_r <= (age_high_r == '0 && !age_low_r[HALF_W-1]) ||
            (age_high_r == '1 && age_low_r[HALF_W-1]);
        age_r <= ROOM_W'(signed'(age_low_r[HALF_W-1:0]));
        // Refuse a main finger whose chip is only planned, because its first chip lies ahead
        lag_ok_r <= i_verify || i_period <= CODE_PHASE_W'(64) || lag_r < 64;
      end
      STEP_SPAN: begin
        dist_r <= dist_r + ROOM_W'(span_minus_one);
      end
      STEP_ROOM: begin
        room_r   <= (dist_r <<< 1) - ROOM_W'(slew_r >> 1);
        refund_r <= ROOM_W'(slew_r >> 1) - ROOM_W'(JUMP_LEAD);
      end
      STEP_AGE: begin
        room_r <= room_r - age_r;
      end
      STEP_LEAD: begin
        room_r <= room_r - lead_r;
      end
      STEP_MORE: begin
        if (room_r < 0) begin
          room_r  <= room_r + gain_r;
          dist_r  <= dist_r + ROOM_W'(unit_r);
          slew_r  <= slew_r + unit_r;
          added_r <= 1'b1;
        end
      end
      STEP_SPARE: begin
        if (!rem_busy_r) begin
          room_r       <= room_r + refund_r;
          jump_phase_r <= (CODE_PHASE_W + 1)'(base_rem_r);
        end
      end
      STEP_LESS: begin
        if (back_room >= 0) begin
          room_r       <= back_room;
          dist_r       <= dist_r - ROOM_W'(unit_r);
          jump_phase_r <= jump_phase_r - (CODE_PHASE_W + 1)'(unit_rem_r);
          jump_r       <= 1'b1;
        end
      end
      STEP_LESS_WRAP: begin
        if (jump_phase_r < 0) jump_phase_r <= jump_phase_r + (CODE_PHASE_W + 1)'(period_r);
      end
      STEP_REACH: begin
        room_r <= (dist_r <<< 1) - ROOM_W'(half_window);
      end
      default: begin
      end
    endcase
  end

  // Step the run back one symbol unit while it still starts in time with a jump
  assign back_room = room_r - back_cost_r;

  // Keep the period of the placement in case the configuration changes under it
  always_ff @(posedge i_clk) begin
    if (i_start) period_r <= i_period;
  end

  // Reduce the boundary phase and the symbol unit modulo P, one bit per cycle
  assign base_shift = {base_rem_r, base_value_r[REM_W-1]};
  assign unit_shift = {unit_rem_r, unit_value_r[REM_W-1]};
  assign base_less  = {1'b0, base_shift} - (REM_W + 1)'(period_r);
  assign unit_less  = {1'b0, unit_shift} - (REM_W + 1)'(period_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rem_busy_r  <= 1'b0;
      rem_count_r <= '0;
    end else if (step_r == STEP_DIST) begin
      rem_busy_r  <= 1'b1;
      rem_count_r <= '0;
    end else if (rem_busy_r) begin
      rem_count_r <= rem_count_r + 1'b1;
      if (rem_count_r == COUNT_W'(REM_STEPS - 1)) rem_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r == STEP_DIST) begin
      base_rem_r   <= '0;
      unit_rem_r   <= '0;
      base_value_r <= REM_W'(i_copy_phase) + REM_W'(slew_r);
      unit_value_r <= REM_W'(unit_r);
    end else if (rem_busy_r) begin
      base_rem_r   <= CODE_PHASE_W'(base_less[REM_W] ? base_shift : base_less[REM_W-1:0]);
      unit_rem_r   <= CODE_PHASE_W'(unit_less[REM_W] ? unit_shift : unit_less[REM_W-1:0]);
      base_value_r <= base_value_r << 1;
      unit_value_r <= unit_value_r << 1;
    end
  end

  // Start index, the main finger's index plus the room, in two halves
  snf_dwell_add u_start_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_low  (step_r == STEP_LOW),
      .i_high (step_r == STEP_HIGH),
      .i_a    (i_main_index),
      .i_b    ({{(INDEX_W - ROOM_W) {room_r[ROOM_W-1]}}, room_r}),
      .o_sum  (start_index)
  );

  // Compare the start with the live index, three samples late
  always_ff @(posedge i_clk) begin
    ahead_low_r <= {1'b0, start_low} - {1'b0, i_index[HALF_W-1:0]};
    ahead_high_r <= start_high - i_index[INDEX_W-1:HALF_W];
    ahead_top_r <= ahead_high_r - HALF_W'(ahead_low_r[HALF_W]);
    ahead_keep_r <= ahead_low_r[HALF_W-1:0];
    in_time_r    <= (ahead_top_r == '0) &&
        (ahead_keep_r >= HALF_W'(LONG_START + PRESENT_MARGIN));
  end

  assign o_done        = done_r;
  assign o_ok          = ok_r;
  assign o_slew        = slew_r;
  assign o_jump        = jump_r;
  assign o_jump_phase  = CODE_PHASE_W'(jump_phase_r);
  assign o_start_index = start_index;
  assign o_in_time     = in_time_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == STEP_IDLE)
  else $error("snf_dwell_aim: start while busy");

  a_gain_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r == STEP_MORE |-> gain_r > 0)
  else $error("snf_dwell_aim: a symbol step gains no time");

  a_jump_reduced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && o_ok && o_jump |-> o_jump_phase < period_r && !i_verify)
  else $error("snf_dwell_aim: jump to phase %0d outside the period", o_jump_phase);

  a_lag_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && o_ok && !i_verify && i_period > CODE_PHASE_W'(64) |-> lag_r < 64)
  else $error("snf_dwell_aim: run placed with the copy %0d chips past the main finger", lag_r);
`endif

endmodule
