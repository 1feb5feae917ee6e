// FLL bias of the first dump

module snf_dwell_bias
  import snf_pkg::*;
#(
    localparam int GAP_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Hand-off carrier word set in the next cycle, its offset from the search centre
    input logic                           i_word,
    input logic signed [BIN_OFFSET_W-1:0] i_offset,
    input logic        [       GAP_W-1:0] i_index_low,

    // Finger 0 assignment
    input logic             i_assign,
    input logic [GAP_W-1:0] i_start_low,
    input logic [ SF_W-1:0] i_dump_chips,
    input logic             i_cancel,

    // Phase lag of the first dump behind the new word, 4096 is a turn
    output logic                      o_valid,
    output logic signed [ANGLE_W-1:0] o_bias
);

  // The sample that enters the frontend in the cycle after the word is set is the last one on the
  // old word, and the frontend shows its index 20 cycles after the word is issued.
  localparam int WORD_CYCLES = 20;
  localparam int TIMER_W = $clog2(WORD_CYCLES);
  localparam int GAP_LIMIT = 64;
  localparam int COUNT_W = $clog2(GAP_LIMIT) + 1;
  localparam int SUM_W = 2 * COUNT_W;
  localparam int MAGNITUDE_W = BIN_OFFSET_W - 1;
  localparam int QUOTIENT_W = ANGLE_W - 1;
  localparam int PRODUCT_W = MAGNITUDE_W + SUM_W;
  localparam int DIVISOR_W = SF_W + 6;
  localparam int NUMERATOR_W = ((PRODUCT_W > DIVISOR_W) ? PRODUCT_W : DIVISOR_W) + 1;
  localparam int REST_W = DIVISOR_W + 1;
  localparam int STEP_COUNT_W = $clog2(QUOTIENT_W);

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_WAIT,
    STEP_GAP,
    STEP_HALF,
    STEP_COUNT,
    STEP_SPAN,
    STEP_SUM,
    STEP_PRODUCT,
    STEP_ROUND,
    STEP_LOAD,
    STEP_DIVIDE,
    STEP_DONE
  } step_e;

  step_e                          step_r;
  logic        [     TIMER_W-1:0] timer_r;
  logic                           timing_r;
  logic                           captured_r;
  logic                           assigned_r;
  logic        [       GAP_W-1:0] centre_r;
  logic        [       GAP_W-1:0] start_r;
  logic                           negative_r;
  logic        [ MAGNITUDE_W-1:0] magnitude_r;
  logic        [       GAP_W-1:0] gap_r;
  logic        [     COUNT_W-1:0] gap_plus_r;
  logic        [     COUNT_W-1:0] chips_r;
  logic        [     COUNT_W-1:0] span_r;
  logic        [       SUM_W-1:0] sum_r;
  logic        [   PRODUCT_W-1:0] product_r;
  logic        [ NUMERATOR_W-1:0] numerator_r;
  logic        [      REST_W-1:0] rest_r;
  logic        [  QUOTIENT_W-1:0] quotient_r;
  logic        [STEP_COUNT_W-1:0] count_r;
  logic                           valid_r;
  logic signed [     ANGLE_W-1:0] bias_r;
  logic        [   DIVISOR_W-1:0] divisor;
  logic        [      REST_W-1:0] rest_next;
  logic        [      REST_W-1:0] rest_less;
  logic                           gap_none;
  logic                           gap_wide;
  logic        [     COUNT_W-1:0] half;
  logic        [        SF_W-1:0] dump_chips_r;

  assign divisor   = {dump_chips_r, 6'd0};
  assign gap_none  = gap_r[GAP_W-1] || (gap_r == '0);
  assign gap_wide  = !gap_none && (gap_r >= GAP_W'(GAP_LIMIT));
  assign half      = gap_plus_r >> 1;
  assign rest_next = {rest_r[REST_W-2:0], numerator_r[NUMERATOR_W-1]};
  assign rest_less = rest_next - REST_W'(divisor);

  // Read the index of the last sample on the old word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cancel) begin
      timing_r   <= 1'b0;
      captured_r <= 1'b0;
    end else if (i_word) begin
      timing_r   <= 1'b1;
      captured_r <= 1'b0;
      timer_r    <= TIMER_W'(WORD_CYCLES - 1);
    end else if (timing_r) begin
      timer_r <= timer_r - 1'b1;
      if (timer_r == '0) begin
        timing_r   <= 1'b0;
        captured_r <= 1'b1;
      end
    end else if (step_r == STEP_DONE) begin
      captured_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (timing_r && timer_r == '0) centre_r <= i_index_low + GAP_W'(RRC_DELAY);
    if (i_word) begin
      negative_r  <= i_offset[BIN_OFFSET_W-1];
      magnitude_r <= i_offset[BIN_OFFSET_W-1] ? MAGNITUDE_W'(-i_offset) : MAGNITUDE_W'(i_offset);
    end
  end

  // Take finger 0's first chip
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cancel) begin
      assigned_r <= 1'b0;
    end else if (i_assign) begin
      assigned_r <= 1'b1;
    end else if (step_r == STEP_DONE) begin
      assigned_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_assign) start_r <= i_start_low;
  end

  // Sum the lags of the chips centred ahead of the new word, then scale by the offset over the dump
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cancel || i_word) begin
      step_r  <= STEP_IDLE;
      valid_r <= 1'b0;
    end else begin
      valid_r <= 1'b0;
      case (step_r)
        STEP_IDLE: begin
          if (timing_r || captured_r) step_r <= STEP_WAIT;
        end
        STEP_WAIT: begin
          if (captured_r && assigned_r) step_r <= STEP_GAP;
        end
        STEP_GAP:     step_r <= STEP_HALF;
        STEP_HALF:    step_r <= gap_none ? STEP_DONE : STEP_COUNT;
        STEP_COUNT:   step_r <= STEP_SPAN;
        STEP_SPAN:    step_r <= STEP_SUM;
        STEP_SUM:     step_r <= STEP_PRODUCT;
        STEP_PRODUCT: step_r <= STEP_ROUND;
        STEP_ROUND:   step_r <= STEP_LOAD;
        STEP_LOAD:    step_r <= STEP_DIVIDE;
        STEP_DIVIDE: begin
          if (count_r == '0) step_r <= STEP_DONE;
        end
        STEP_DONE: begin
          valid_r <= 1'b1;
          step_r  <= STEP_IDLE;
        end
        default:      step_r <= STEP_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (step_r)
      STEP_WAIT: dump_chips_r <= i_dump_chips;
      STEP_GAP: gap_r <= centre_r - start_r;
      STEP_HALF: begin
        // The lead keeps the gap well inside the limit, which an assertion checks
        gap_plus_r <= gap_wide ? COUNT_W'(GAP_LIMIT) : COUNT_W'(gap_r) + COUNT_W'(1);
        quotient_r <= '0;
      end
      STEP_COUNT: begin
        chips_r <= (SF_W'(half) > dump_chips_r) ? COUNT_W'(dump_chips_r) : half;
      end
      STEP_SPAN: span_r <= gap_plus_r - chips_r;
      STEP_SUM: sum_r <= chips_r * span_r;
      STEP_PRODUCT: product_r <= magnitude_r * sum_r;
      STEP_ROUND: begin
        // Round to the nearest step with half the divisor
        numerator_r <= NUMERATOR_W'(product_r) + NUMERATOR_W'({dump_chips_r, 5'd0});
      end
      STEP_LOAD: begin
        // The bias stays below 2^11, so the divide starts on the numerator's top bits
        rest_r      <= REST_W'(numerator_r >> QUOTIENT_W);
        numerator_r <= numerator_r << (NUMERATOR_W - QUOTIENT_W);
        count_r     <= STEP_COUNT_W'(QUOTIENT_W - 1);
      end
      STEP_DIVIDE: begin
        rest_r      <= rest_less[REST_W-1] ? rest_next : rest_less;
        quotient_r  <= {quotient_r[QUOTIENT_W-2:0], !rest_less[REST_W-1]};
        numerator_r <= numerator_r << 1;
        count_r     <= count_r - 1'b1;
      end
      STEP_DONE: begin
        bias_r <= negative_r ? -ANGLE_W'(quotient_r) : ANGLE_W'(quotient_r);
      end
      default: begin
      end
    endcase
  end

  assign o_valid = valid_r;
  assign o_bias  = bias_r;

`ifndef SYNTHESIS
  a_gap_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r == STEP_HALF |-> !gap_wide)
  else $error("snf_dwell_bias: finger 0 starts %0d samples ahead of the new word", gap_r);

  a_first_dump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_COUNT |-> SF_W'(half) <= dump_chips_r)
  else $error("snf_dwell_bias: chips ahead of the new word run past the first dump");

  a_quotient_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_DIVIDE |-> rest_r < REST_W'(divisor))
  else $error("snf_dwell_bias: bias beyond the angle range");
`endif

endmodule
