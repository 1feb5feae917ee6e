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
  localparam int REST_W = ROOT_W + 3;
  localparam int DEN_W = ROOT_W + 3;
  localparam int COUNT_W = $clog2(ROOT_W);
  localparam logic [FRACTION_BITS-1:0] HALF_BIN = FRACTION_BITS'(1) << (FRACTION_BITS - 1);

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_ROOT,
    STEP_FORM,
    STEP_CLAMP,
    STEP_DIVIDE,
    STEP_DONE
  } step_e;

  step_e                     step_r;
  logic  [      COUNT_W-1:0] count_r;
  logic                      done_r;

  // Three magnitudes, one bit per step each
  logic  [   RADICAND_W-1:0] radicand_r  [3];
  logic  [       REST_W-1:0] rest_r      [3];
  logic  [       ROOT_W-1:0] root_r      [3];
  logic  [       REST_W-1:0] rest_next   [3];
  logic  [       REST_W-1:0] trial       [3];
  logic                      fits        [3];

  // Parabola through the magnitudes
  logic                      negative_r;
  logic                      zero_r;
  logic  [        DEN_W-1:0] size_r;
  logic  [        DEN_W-1:0] den_r;
  logic  [        DEN_W-1:0] remainder_r;
  logic  [FRACTION_BITS-1:0] quotient_r;
  logic  [          DEN_W:0] numerator;
  logic  [          DEN_W:0] denominator;
  logic  [          DEN_W:0] shifted;

  for (genvar i = 0; i < 3; i++) begin : g_root
    assign rest_next[i] = {rest_r[i][REST_W-3:0], radicand_r[i][RADICAND_W-1-:2]};
    assign trial[i] = REST_W'({root_r[i], 2'b01});
    assign fits[i] = rest_next[i] >= trial[i];
  end

  // Form m_above - m_below and 2 (2 m_peak - m_above - m_below)
  assign numerator = (DEN_W + 1)'(root_r[2]) - (DEN_W + 1)'(root_r[0]);
  assign denominator = ((DEN_W + 1)'(root_r[1]) << 2) - ((DEN_W + 1)'(root_r[2]) << 1) -
      ((DEN_W + 1)'(root_r[0]) << 1);
  assign shifted = {remainder_r, 1'b0};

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
        STEP_CLAMP:
        step_r <= (zero_r || ({size_r, 1'b0} >= {1'b0, den_r})) ? STEP_DONE : STEP_DIVIDE;
        STEP_DIVIDE: begin
          if (count_r == '0) step_r <= STEP_DONE;
        end
        STEP_DONE: begin
          done_r <= 1'b1;
          step_r <= STEP_IDLE;
        end
        default: step_r <= STEP_IDLE;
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
        count_r       <= COUNT_W'(ROOT_W - 1);
      end
      STEP_ROOT: begin
        for (int i = 0; i < 3; i++) begin
          radicand_r[i] <= radicand_r[i] << 2;
          rest_r[i]     <= fits[i] ? rest_next[i] - trial[i] : rest_next[i];
          root_r[i]     <= {root_r[i][ROOT_W-2:0], fits[i]};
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
        count_r    <= COUNT_W'(FRACTION_BITS - 1);
      end
      STEP_CLAMP: begin
        remainder_r <= size_r;
        if (zero_r) quotient_r <= '0;
        else if ({size_r, 1'b0} >= {1'b0, den_r}) quotient_r <= HALF_BIN;
      end
      STEP_DIVIDE: begin
        remainder_r <= (shifted >= {1'b0, den_r}) ? DEN_W'(shifted - {1'b0, den_r}) :
            DEN_W'(shifted);
        quotient_r <= {quotient_r[FRACTION_BITS-2:0], shifted >= {1'b0, den_r}};
        count_r <= count_r - 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign o_done     = done_r;
  assign o_fraction = negative_r ? -$signed({1'b0, quotient_r}) : $signed({1'b0, quotient_r});

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == STEP_IDLE)
  else $error("snf_dwell_fraction: start while busy");

  a_within_half_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> quotient_r <= HALF_BIN)
  else $error("snf_dwell_fraction: fraction %0d beyond half a bin", quotient_r);
`endif

endmodule
