// Slew of a copied generator onto a new path

module snf_dwell_slew
  import snf_pkg::*;
#(
    localparam int DELAY_W = 32,
    localparam int SLEW_W  = CODE_PHASE_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Operands, held from i_start to o_done
    input logic                           i_start,
    input logic        [     INDEX_W-1:0] i_target_index,
    input logic        [CODE_PHASE_W-1:0] i_target_phase,
    input logic        [     INDEX_W-1:0] i_main_index,
    input logic        [      FINE_W-1:0] i_main_fine,
    input logic        [CODE_PHASE_W-1:0] i_main_phase,
    input logic        [CODE_PHASE_W-1:0] i_copy_phase,
    input logic signed [     DELAY_W-1:0] i_delay,
    input logic        [CODE_PHASE_W-1:0] i_period,

    // Chips to step the copy so that it shows the target phase at the target index
    output logic                     o_done,
    output logic                     o_ok,
    output logic signed [SLEW_W-1:0] o_slew
);

  localparam int HALF_W = INDEX_W / 2;
  localparam int SPAN_W = 20;
  localparam int WIDE_W = 28;
  localparam int LOOP_MAX = 1023;
  localparam int LOOP_W = $clog2(LOOP_MAX + 1);
  localparam int PHASE_X_W = CODE_PHASE_W + 2;

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_LOW,
    STEP_HIGH,
    STEP_WRAP,
    STEP_TIME,
    STEP_DELAY,
    STEP_ROUND,
    STEP_COPY,
    STEP_THRESHOLD,
    STEP_LOOP,
    STEP_CHECK
  } step_e;

  step_e                       step_r;
  logic        [     HALF_W:0] low_r;
  logic        [   HALF_W-1:0] high_r;
  logic signed [PHASE_X_W-1:0] copy_offset_r;
  logic signed [PHASE_X_W-1:0] residue_r;
  logic signed [   WIDE_W-1:0] wide_r;
  logic signed [   WIDE_W-1:0] estimate_r;
  logic signed [   WIDE_W-1:0] threshold_r;
  logic signed [   WIDE_W-1:0] slew_r;
  logic        [   LOOP_W-1:0] loop_r;
  logic                        ok_r;
  logic                        done_r;
  logic        [  INDEX_W-1:0] index_diff;
  logic                        span_fits;
  logic                        delay_fits;

  assign index_diff = {high_r, low_r[HALF_W-1:0]};
  assign span_fits = (index_diff[INDEX_W-1:SPAN_W-1] == '0) || (index_diff[INDEX_W-1:SPAN_W-1] == '1);
  assign delay_fits = (i_delay[DELAY_W-1:WIDE_W-1] == '0) || (i_delay[DELAY_W-1:WIDE_W-1] == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
      done_r <= 1'b0;
      ok_r   <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (step_r)
        STEP_IDLE: if (i_start) step_r <= STEP_LOW;
        STEP_LOW: step_r <= STEP_HIGH;
        STEP_HIGH: step_r <= STEP_WRAP;
        STEP_WRAP: step_r <= STEP_TIME;
        STEP_TIME: begin
          ok_r   <= span_fits && delay_fits;
          step_r <= STEP_DELAY;
        end
        STEP_DELAY: step_r <= STEP_ROUND;
        STEP_ROUND: step_r <= STEP_COPY;
        STEP_COPY: step_r <= STEP_THRESHOLD;
        STEP_THRESHOLD: step_r <= STEP_LOOP;
        STEP_LOOP: begin
          if (slew_r >= threshold_r) begin
            step_r <= STEP_CHECK;
          end else if (loop_r == LOOP_W'(LOOP_MAX)) begin
            ok_r   <= 1'b0;
            step_r <= STEP_CHECK;
          end
        end
        STEP_CHECK: begin
          if (slew_r <= 0 || slew_r >= WIDE_W'(1 << CODE_PHASE_W)) ok_r <= 1'b0;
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
        low_r         <= {1'b0, i_target_index[HALF_W-1:0]} - {1'b0, i_main_index[HALF_W-1:0]};
        copy_offset_r <= PHASE_X_W'(i_copy_phase) - PHASE_X_W'(i_main_phase);
        residue_r     <= PHASE_X_W'(i_target_phase) - PHASE_X_W'(i_copy_phase);
      end
      STEP_HIGH: begin
        high_r <= i_target_index[INDEX_W-1:HALF_W] - i_main_index[INDEX_W-1:HALF_W] -
            HALF_W'(low_r[HALF_W]);
      end
      STEP_WRAP: begin
        // Both phase differences into 0 .. P-1
        if (copy_offset_r < 0) copy_offset_r <= copy_offset_r + PHASE_X_W'(i_period);
        if (residue_r < 0) residue_r <= residue_r + PHASE_X_W'(i_period);
      end
      STEP_TIME: begin
        // Time from the main chip to the target in 1/64 sample
        wide_r <= WIDE_W'({index_diff[SPAN_W-1:0], 6'd0}) + WIDE_W'({i_main_fine, 1'b0});
      end
      STEP_DELAY: begin
        wide_r <= wide_r - WIDE_W'(i_delay);
      end
      STEP_ROUND: begin
        estimate_r <= (wide_r + WIDE_W'(64)) >>> 7;
      end
      STEP_COPY: begin
        // The copy may already be a few chips past the main finger's last status
        estimate_r <= estimate_r - WIDE_W'(copy_offset_r);
      end
      STEP_THRESHOLD: begin
        threshold_r <= estimate_r - WIDE_W'(i_period >> 1);
        slew_r      <= WIDE_W'(residue_r);
        loop_r      <= '0;
      end
      STEP_LOOP: begin
        if (slew_r < threshold_r) begin
          slew_r <= slew_r + WIDE_W'(i_period);
          loop_r <= loop_r + 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  assign o_done = done_r;
  assign o_ok   = ok_r;
  assign o_slew = SLEW_W'(slew_r);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == STEP_IDLE)
  else $error("snf_dwell_slew: start while busy");
`endif

endmodule
