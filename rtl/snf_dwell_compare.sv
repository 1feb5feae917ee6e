// Path delay against a finger, modulo the code period

module snf_dwell_compare
  import snf_pkg::*;
#(
    localparam int DELAY_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Chip of the candidate and of the reference, held from i_start to o_done
    input logic                    i_start,
    input logic [     INDEX_W-1:0] i_cand_index,
    input logic [      FINE_W-1:0] i_cand_fine,
    input logic [CODE_PHASE_W-1:0] i_cand_phase,
    input logic [     INDEX_W-1:0] i_ref_index,
    input logic [      FINE_W-1:0] i_ref_fine,
    input logic [CODE_PHASE_W-1:0] i_ref_phase,
    input logic [CODE_PHASE_W-1:0] i_period,
    input logic [             5:0] i_window,

    // Delay of the candidate behind the reference in 1/128 chip
    output logic                      o_done,
    output logic signed [DELAY_W-1:0] o_delay,
    output logic                      o_far,
    output logic                      o_near,
    output logic                      o_within
);

  localparam int HALF_W = INDEX_W / 2;
  localparam int SPAN_W = 30;
  localparam int CHIPS_W = SPAN_W - 1;
  localparam int REDUCE_STEPS = CHIPS_W;
  localparam int SHIFT_W = CHIPS_W + REDUCE_STEPS - 1;
  localparam int PHASE_X_W = CODE_PHASE_W + 2;
  localparam int ONE_CHIP = 128;

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_LOW,
    STEP_HIGH,
    STEP_SPAN,
    STEP_ABS,
    STEP_REDUCE,
    STEP_SIGN,
    STEP_PHASE,
    STEP_WRAP_LOW,
    STEP_WRAP_HIGH,
    STEP_HALF,
    STEP_FOLD,
    STEP_MAGNITUDE,
    STEP_FLAGS
  } step_e;

  step_e                                  step_r;
  logic        [                HALF_W:0] low_r;
  logic        [              HALF_W-1:0] high_r;
  logic signed [           PHASE_X_W-1:0] phase_diff_r;
  logic signed [                     7:0] fine_diff_r;
  logic signed [              SPAN_W-1:0] span_r;
  logic                                   far_r;
  logic                                   negative_r;
  logic        [             CHIPS_W-1:0] chips_r;
  logic        [             SHIFT_W-1:0] period_shift_r;
  logic        [$clog2(REDUCE_STEPS)-1:0] count_r;
  logic signed [           PHASE_X_W-1:0] residue_r;
  logic        [                     6:0] fraction_r;
  logic signed [             DELAY_W-1:0] delay_r;
  logic        [             DELAY_W-1:0] magnitude_r;
  logic                                   near_r;
  logic                                   within_r;
  logic                                   done_r;
  logic        [             INDEX_W-1:0] index_diff;
  logic                                   span_fits;
  logic        [             DELAY_W-1:0] half_period;
  logic        [             DELAY_W-1:0] full_period;

  assign index_diff = {high_r, low_r[HALF_W-1:0]};
  assign span_fits = (index_diff[INDEX_W-1:SPAN_W-1] == '0) || (index_diff[INDEX_W-1:SPAN_W-1] == '1);
  assign half_period = DELAY_W'({i_period, 6'd0});
  assign full_period = DELAY_W'({i_period, 7'd0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
      done_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (step_r)
        STEP_IDLE: if (i_start) step_r <= STEP_LOW;
        STEP_LOW: step_r <= STEP_HIGH;
        STEP_HIGH: step_r <= STEP_SPAN;
        STEP_SPAN: step_r <= STEP_ABS;
        STEP_ABS: step_r <= STEP_REDUCE;
        STEP_REDUCE: if (count_r == '0) step_r <= STEP_SIGN;
        STEP_SIGN: step_r <= STEP_PHASE;
        STEP_PHASE: step_r <= STEP_WRAP_LOW;
        STEP_WRAP_LOW: step_r <= STEP_WRAP_HIGH;
        STEP_WRAP_HIGH: step_r <= STEP_HALF;
        STEP_HALF: step_r <= STEP_FOLD;
        STEP_FOLD: step_r <= STEP_MAGNITUDE;
        STEP_MAGNITUDE: step_r <= STEP_FLAGS;
        STEP_FLAGS: begin
          done_r <= 1'b1;
          step_r <= STEP_IDLE;
        end
        default: step_r <= STEP_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (step_r)
      STEP_LOW: begin
        // Subtract the sample indices, phases and fine parts
        low_r        <= {1'b0, i_cand_index[HALF_W-1:0]} - {1'b0, i_ref_index[HALF_W-1:0]};
        phase_diff_r <= PHASE_X_W'(i_cand_phase) - PHASE_X_W'(i_ref_phase);
        fine_diff_r  <= {7'(i_ref_fine) - 7'(i_cand_fine), 1'b0};
      end
      STEP_HIGH: begin
        high_r <= i_cand_index[INDEX_W-1:HALF_W] - i_ref_index[INDEX_W-1:HALF_W] - HALF_W'(low_r[HALF_W]);
      end
      STEP_SPAN: begin
        // Time difference in 1/64 sample, kept as whole samples and six fraction bits
        // A fine step is 1/64 chip, so the doubled fine difference can borrow up to two samples.
        far_r  <= !span_fits;
        span_r <= SPAN_W'(index_diff) + SPAN_W'(fine_diff_r >>> 6);
      end
      STEP_ABS: begin
        // Whole chips e = time / 128 and the leftover fraction
        negative_r     <= span_r[SPAN_W-1];
        chips_r        <= span_r[SPAN_W-1] ? CHIPS_W'(-(span_r >>> 1)) : CHIPS_W'(span_r >>> 1);
        fraction_r     <= {span_r[0], fine_diff_r[5:0]};
        period_shift_r <= SHIFT_W'({i_period, (REDUCE_STEPS - 1)'(0)});
        count_r        <= ($clog2(REDUCE_STEPS))'(REDUCE_STEPS - 1);
      end
      STEP_REDUCE: begin
        if (period_shift_r[SHIFT_W-1:CHIPS_W] == '0 && chips_r >= period_shift_r[CHIPS_W-1:0]) begin
          chips_r <= chips_r - period_shift_r[CHIPS_W-1:0];
        end
        period_shift_r <= period_shift_r >> 1;
        count_r        <= count_r - 1'b1;
      end
      STEP_SIGN: begin
        residue_r <= (negative_r && chips_r != '0) ? PHASE_X_W'(i_period) - PHASE_X_W'(chips_r) :
            PHASE_X_W'(chips_r);
      end
      STEP_PHASE: begin
        residue_r <= residue_r - phase_diff_r;
      end
      STEP_WRAP_LOW: begin
        if (residue_r < 0) residue_r <= residue_r + PHASE_X_W'(i_period);
      end
      STEP_WRAP_HIGH: begin
        if (residue_r >= PHASE_X_W'(i_period)) residue_r <= residue_r - PHASE_X_W'(i_period);
      end
      STEP_HALF: begin
        delay_r <= DELAY_W'({residue_r[CODE_PHASE_W-1:0], fraction_r});
      end
      STEP_FOLD: begin
        // Fold into -P/2 .. P/2 chips
        if ($unsigned(delay_r) >= half_period) delay_r <= delay_r - full_period;
      end
      STEP_MAGNITUDE: begin
        magnitude_r <= delay_r[DELAY_W-1] ? -delay_r : delay_r;
      end
      STEP_FLAGS: begin
        near_r   <= magnitude_r <= ONE_CHIP;
        within_r <= magnitude_r <= DELAY_W'({i_window, 7'd0});
      end
      default: begin
      end
    endcase
  end

  assign o_done   = done_r;
  assign o_delay  = delay_r;
  assign o_far    = far_r;
  assign o_near   = near_r && !far_r;
  assign o_within = within_r && !far_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == STEP_IDLE)
  else $error("snf_dwell_compare: start while busy");
`endif

endmodule
