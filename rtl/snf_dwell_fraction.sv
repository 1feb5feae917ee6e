// Carrier fraction between bins

module snf_dwell_fraction
  import snf_pkg::*;
#(
    localparam int FRACTION_BITS = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    // Winning bin and its neighbours, taken with i_start
    input logic                  i_start,
    input logic [ACQ_CELL_W-1:0] i_below,
    input logic [ACQ_CELL_W-1:0] i_peak,
    input logic [ACQ_CELL_W-1:0] i_above,

    // Offset from the winning bin in 1/128 bin, valid from o_done until the next i_start
    output logic                          o_done,
    output logic signed [FRACTION_BITS:0] o_fraction
);

  localparam int ROOT_FRACTION = 4;
  localparam int ROOT_W = ACQ_CELL_W / 2 + ROOT_FRACTION;
  localparam int RADICAND_W = 2 * ROOT_W;
  localparam int REST_W = ROOT_W + 5;
  localparam int DEN_W = ROOT_W + 3;
  localparam int WORK_W = DEN_W + 4;
  localparam int COUNT_W = $clog2(ROOT_W);
  localparam int ROOT_STEPS = ROOT_W / 2;
  localparam int DIVIDE_STEPS = (FRACTION_BITS - 1) / 2;
  localparam logic [FRACTION_BITS-1:0] HALF_BIN = FRACTION_BITS'(1) << (FRACTION_BITS - 1);

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_ROOT,
    STEP_FORM,
    STEP_CLAMP,
    STEP_DIVIDE
  } step_e;

  step_e                     step_r;
  logic  [      COUNT_W-1:0] count_r;
  logic                      done_r;

  // Three magnitudes, two bits per step each
  logic  [   RADICAND_W-1:0] radicand_r   [  3];
  logic  [       REST_W-1:0] rest_r       [  3];
  logic  [       ROOT_W-1:0] root_r       [  3];
  logic  [       REST_W-1:0] triple_r     [  3];
  logic  [       REST_W-1:0] rest_next    [  3];
  logic  [       REST_W-1:0] trial        [1:3] [3];
  logic  [         REST_W:0] less         [1:3] [3];
  logic  [              1:0] digit        [  3];

  // Parabola through the magnitudes
  logic                      negative_r;
  logic                      zero_r;
  logic  [        DEN_W-1:0] size_r;
  logic  [        DEN_W-1:0] den_r;
  logic  [       WORK_W-1:0] den_triple_r;
  logic  [       WORK_W-1:0] remainder_r;
  logic  [FRACTION_BITS-1:0] quotient_r;
  logic  [          DEN_W:0] numerator;
  logic  [          DEN_W:0] denominator;
  logic  [       WORK_W-1:0] shifted;
  logic  [         WORK_W:0] over         [1:3];
  logic  [              1:0] quarter;
  logic                      clamp;

  // Try the root digits 1 to 3 on every magnitude at once
  // With the root r so far, digit q costs 8 r q + q^2 of the remainder, and triple_r holds 3 r + 1
  // so that digit 3 needs no adder of its own.
  for (genvar i = 0; i < 3; i++) begin : g_root
    assign rest_next[i] = {rest_r[i][REST_W-5:0], radicand_r[i][RADICAND_W-1-:4]};
    assign trial[1][i]  = REST_W'({root_r[i], 3'b001});
    assign trial[2][i]  = REST_W'({root_r[i], 4'b0100});
    assign trial[3][i]  = {triple_r[i][REST_W-4:0], 3'b001};
    for (genvar q = 1; q <= 3; q++) begin : g_trial
      assign less[q][i] = {1'b0, rest_next[i]} - {1'b0, trial[q][i]};
    end
    assign digit[i] = !less[3][i][REST_W] ? 2'd3 : !less[2][i][REST_W] ? 2'd2 :
        !less[1][i][REST_W] ? 2'd1 : 2'd0;
  end

  // Form m_above - m_below and 2 (2 m_peak - m_above - m_below)
  assign numerator = (DEN_W + 1)'(root_r[2]) - (DEN_W + 1)'(root_r[0]);
  assign denominator = ((DEN_W + 1)'(root_r[1]) << 2) - ((DEN_W + 1)'(root_r[2]) << 1) -
      ((DEN_W + 1)'(root_r[0]) << 1);
  assign clamp = {size_r, 1'b0} >= {1'b0, den_r};

  // Take two quotient bits per step against the denominator, twice and three times it
  assign shifted = {remainder_r[WORK_W-3:0], 2'b00};
  assign over[1] = {1'b0, shifted} - (WORK_W + 1)'(den_r);
  assign over[2] = {1'b0, shifted} - (WORK_W + 1)'({den_r, 1'b0});
  assign over[3] = {1'b0, shifted} - {1'b0, den_triple_r};
  assign quarter = !over[3][WORK_W] ? 2'd3 : !over[2][WORK_W] ? 2'd2 : !over[1][WORK_W] ? 2'd1 :
      2'd0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
      done_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (step_r)
        STEP_IDLE: begin
          if (i_start) step_r <= STEP_ROOT;
        end
        STEP_ROOT: begin
          if (count_r == '0) step_r <= STEP_FORM;
        end
        STEP_FORM: step_r <= STEP_CLAMP;
        STEP_CLAMP: begin
          if (zero_r || clamp) begin
            done_r <= 1'b1;
            step_r <= STEP_IDLE;
          end else begin
            step_r <= STEP_DIVIDE;
          end
        end
        STEP_DIVIDE: begin
          if (count_r == '0) begin
            done_r <= 1'b1;
            step_r <= STEP_IDLE;
          end
        end
        default:   step_r <= STEP_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (step_r)
      STEP_IDLE: begin
        radicand_r[0] <= RADICAND_W'({i_below, (2 * ROOT_FRACTION)'(0)});
        radicand_r[1] <= RADICAND_W'({i_peak, (2 * ROOT_FRACTION)'(0)});
        radicand_r[2] <= RADICAND_W'({i_above, (2 * ROOT_FRACTION)'(0)});
        rest_r        <= '{default: '0};
        root_r        <= '{default: '0};
        triple_r      <= '{default: REST_W'(1)};
        count_r       <= COUNT_W'(ROOT_STEPS - 1);
      end
      STEP_ROOT: begin
        for (int i = 0; i < 3; i++) begin
          radicand_r[i] <= radicand_r[i] << 4;
          case (digit[i])
            2'd3:    rest_r[i] <= less[3][i][REST_W-1:0];
            2'd2:    rest_r[i] <= less[2][i][REST_W-1:0];
            2'd1:    rest_r[i] <= less[1][i][REST_W-1:0];
            default: rest_r[i] <= rest_next[i];
          endcase
          root_r[i]   <= {root_r[i][ROOT_W-3:0], digit[i]};
          // 3 (4 r + q) + 1 = 4 (3 r + 1) + 3 q - 3
          triple_r[i] <= {triple_r[i][REST_W-3:0], 2'b00} + REST_W'(3 * digit[i]) - REST_W'(3);
        end
        count_r <= count_r - 1'b1;
      end
      STEP_FORM: begin
        // A neighbour above the peak leaves no parabola, so the fraction is zero
        negative_r <= numerator[DEN_W];
        size_r     <= numerator[DEN_W] ? DEN_W'(-numerator) : DEN_W'(numerator);
        zero_r     <= (numerator == '0) || denominator[DEN_W] || (denominator == '0);
        den_r      <= DEN_W'(denominator);
        quotient_r <= '0;
        count_r    <= COUNT_W'(DIVIDE_STEPS - 1);
      end
      STEP_CLAMP: begin
        // Below half a bin the top quotient bit is 0, so the divide starts on twice the size
        remainder_r  <= WORK_W'({size_r, 1'b0});
        den_triple_r <= WORK_W'(den_r) + WORK_W'({den_r, 1'b0});
        if (zero_r) quotient_r <= '0;
        else if (clamp) quotient_r <= HALF_BIN;
      end
      STEP_DIVIDE: begin
        case (quarter)
          2'd3:    remainder_r <= over[3][WORK_W-1:0];
          2'd2:    remainder_r <= over[2][WORK_W-1:0];
          2'd1:    remainder_r <= over[1][WORK_W-1:0];
          default: remainder_r <= shifted;
        endcase
        quotient_r <= {quotient_r[FRACTION_BITS-3:0], quarter};
        count_r    <= count_r - 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign o_done     = done_r;
  assign o_fraction = negative_r ? -$signed({1'b0, quotient_r}) : $signed({1'b0, quotient_r});

`ifndef SYNTHESIS
  initial begin
    assert (ROOT_W % 2 == 0 && FRACTION_BITS % 2 == 1)
    else $error("snf_dwell_fraction: root and quotient do not split into two-bit steps");
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == STEP_IDLE)
  else $error("snf_dwell_fraction: start while busy");

  a_within_half_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> quotient_r <= HALF_BIN)
  else $error("snf_dwell_fraction: fraction %0d beyond half a bin", quotient_r);

  a_remainder_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_DIVIDE |-> remainder_r < WORK_W'(den_r))
  else $error("snf_dwell_fraction: remainder %0d not below the denominator", remainder_r);
`endif

endmodule
