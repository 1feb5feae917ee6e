// Acquisition 16-point FFT and energy

module snf_acq_fft
  import snf_pkg::*;
#(
    parameter  int TAG_W     = 16,
    localparam int SEGMENT_W = 11,
    localparam int FFT_W     = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Segment sums
    input logic                        i_valid,
    input logic        [    TAG_W-1:0] i_tag,
    input logic signed [SEGMENT_W-1:0] i_segment_re[ACQ_SEGMENTS],
    input logic signed [SEGMENT_W-1:0] i_segment_im[ACQ_SEGMENTS],
    input logic        [          4:0] i_mag_shift,

    // FFT output, bins 0..15
    output logic                    o_fft_valid,
    output logic        [TAG_W-1:0] o_fft_tag,
    output logic signed [FFT_W-1:0] o_fft_re   [ACQ_BINS],
    output logic signed [FFT_W-1:0] o_fft_im   [ACQ_BINS],

    // Energy per bin
    output logic                  o_valid,
    output logic [     TAG_W-1:0] o_tag,
    output logic [ACQ_CELL_W-1:0] o_energy[ACQ_BINS]
);

  localparam int RADIX = 4;
  localparam int STAGES = 11;
  localparam int FFT_STAGE = 7;
  localparam int HALF_A_W = SEGMENT_W + 1;
  localparam int DFT_A_W = SEGMENT_W + 2;
  localparam int TWIDDLE_W = 16;
  localparam int PRODUCT_W = DFT_A_W + TWIDDLE_W;
  localparam int ROTATED_W = PRODUCT_W + 1;
  localparam int TWIDDLE_FRACTION = 14;
  localparam int DFT_B_IN_W = DFT_A_W + 1;
  localparam int HALF_B_W = DFT_B_IN_W + 1;
  localparam int ENERGY_SUM_W = 32;
  localparam int SQUARE_W = 2 * FFT_W;
  localparam logic [ACQ_CELL_W-1:0] ENERGY_MAX = '1;

  // Twiddles W[m] = (round(2^14 cos(2 pi m/16)), round(-2^14 sin(2 pi m/16))), m = s2 * k1
  localparam logic signed [TWIDDLE_W-1:0] TWIDDLE_RE[10] = '{
      16'sd16384,
      16'sd15137,
      16'sd11585,
      16'sd6270,
      16'sd0,
      -16'sd6270,
      -16'sd11585,
      -16'sd15137,
      -16'sd16384,
      -16'sd15137
  };
  localparam logic signed [TWIDDLE_W-1:0] TWIDDLE_IM[10] = '{
      16'sd0,
      -16'sd6270,
      -16'sd11585,
      -16'sd15137,
      -16'sd16384,
      -16'sd15137,
      -16'sd11585,
      -16'sd6270,
      16'sd0,
      16'sd6270
  };

  logic [STAGES-1:0] valid_r;
  logic [TAG_W-1:0] tag_r[STAGES];

  // Control pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[STAGES-2:0], i_valid};
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) tag_r[0] <= i_tag;
    for (int s = 1; s < STAGES; s++) if (valid_r[s-1]) tag_r[s] <= tag_r[s-1];
  end

  // Stage A, first butterflies over s1 (s = 4 s1 + s2)
  logic signed [HALF_A_W-1:0] half_a_re_r[RADIX][RADIX];
  logic signed [HALF_A_W-1:0] half_a_im_r[RADIX][RADIX];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int s2 = 0; s2 < RADIX; s2++) begin
        half_a_re_r[s2][0] <= HALF_A_W'(i_segment_re[s2]) + HALF_A_W'(i_segment_re[8+s2]);
        half_a_im_r[s2][0] <= HALF_A_W'(i_segment_im[s2]) + HALF_A_W'(i_segment_im[8+s2]);
        half_a_re_r[s2][1] <= HALF_A_W'(i_segment_re[s2]) - HALF_A_W'(i_segment_re[8+s2]);
        half_a_im_r[s2][1] <= HALF_A_W'(i_segment_im[s2]) - HALF_A_W'(i_segment_im[8+s2]);
        half_a_re_r[s2][2] <= HALF_A_W'(i_segment_re[4+s2]) + HALF_A_W'(i_segment_re[12+s2]);
        half_a_im_r[s2][2] <= HALF_A_W'(i_segment_im[4+s2]) + HALF_A_W'(i_segment_im[12+s2]);
        half_a_re_r[s2][3] <= HALF_A_W'(i_segment_re[4+s2]) - HALF_A_W'(i_segment_re[12+s2]);
        half_a_im_r[s2][3] <= HALF_A_W'(i_segment_im[4+s2]) - HALF_A_W'(i_segment_im[12+s2]);
      end
    end
  end

  // Stage A, second butterflies give A[s2][k1]
  logic signed [DFT_A_W-1:0] dft_a_re_r[RADIX][RADIX];
  logic signed [DFT_A_W-1:0] dft_a_im_r[RADIX][RADIX];

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      for (int s2 = 0; s2 < RADIX; s2++) begin
        dft_a_re_r[s2][0] <= DFT_A_W'(half_a_re_r[s2][0]) + DFT_A_W'(half_a_re_r[s2][2]);
        dft_a_im_r[s2][0] <= DFT_A_W'(half_a_im_r[s2][0]) + DFT_A_W'(half_a_im_r[s2][2]);
        dft_a_re_r[s2][2] <= DFT_A_W'(half_a_re_r[s2][0]) - DFT_A_W'(half_a_re_r[s2][2]);
        dft_a_im_r[s2][2] <= DFT_A_W'(half_a_im_r[s2][0]) - DFT_A_W'(half_a_im_r[s2][2]);
        dft_a_re_r[s2][1] <= DFT_A_W'(half_a_re_r[s2][1]) + DFT_A_W'(half_a_im_r[s2][3]);
        dft_a_im_r[s2][1] <= DFT_A_W'(half_a_im_r[s2][1]) - DFT_A_W'(half_a_re_r[s2][3]);
        dft_a_re_r[s2][3] <= DFT_A_W'(half_a_re_r[s2][1]) - DFT_A_W'(half_a_im_r[s2][3]);
        dft_a_im_r[s2][3] <= DFT_A_W'(half_a_im_r[s2][1]) + DFT_A_W'(half_a_re_r[s2][3]);
      end
    end
  end

  // Twiddle products
  logic signed [PRODUCT_W-1:0] product_r[RADIX][RADIX][4];

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      for (int s2 = 0; s2 < RADIX; s2++) begin
        for (int k1 = 0; k1 < RADIX; k1++) begin
          product_r[s2][k1][0] <= PRODUCT_W'(dft_a_re_r[s2][k1]) * PRODUCT_W'(TWIDDLE_RE[s2*k1]);
          product_r[s2][k1][1] <= PRODUCT_W'(dft_a_im_r[s2][k1]) * PRODUCT_W'(TWIDDLE_IM[s2*k1]);
          product_r[s2][k1][2] <= PRODUCT_W'(dft_a_re_r[s2][k1]) * PRODUCT_W'(TWIDDLE_IM[s2*k1]);
          product_r[s2][k1][3] <= PRODUCT_W'(dft_a_im_r[s2][k1]) * PRODUCT_W'(TWIDDLE_RE[s2*k1]);
        end
      end
    end
  end

  // Complex sums at full precision
  logic signed [ROTATED_W-1:0] rotated_re_r[RADIX][RADIX];
  logic signed [ROTATED_W-1:0] rotated_im_r[RADIX][RADIX];

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      for (int s2 = 0; s2 < RADIX; s2++) begin
        for (int k1 = 0; k1 < RADIX; k1++) begin
          rotated_re_r[s2][k1] <= ROTATED_W'(product_r[s2][k1][0]) -
              ROTATED_W'(product_r[s2][k1][1]);
          rotated_im_r[s2][k1] <= ROTATED_W'(product_r[s2][k1][2]) +
              ROTATED_W'(product_r[s2][k1][3]);
        end
      end
    end
  end

  // Round to B[s2][k1]
  logic signed [DFT_B_IN_W-1:0] twiddled_re_r[RADIX][RADIX];
  logic signed [DFT_B_IN_W-1:0] twiddled_im_r[RADIX][RADIX];

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      for (int s2 = 0; s2 < RADIX; s2++) begin
        for (int k1 = 0; k1 < RADIX; k1++) begin
          twiddled_re_r[s2][k1] <= DFT_B_IN_W'((rotated_re_r[s2][k1] +
                                                 ROTATED_W'(1 << (TWIDDLE_FRACTION - 1)))
                                                >>> TWIDDLE_FRACTION);
          twiddled_im_r[s2][k1] <= DFT_B_IN_W'((rotated_im_r[s2][k1] +
                                                 ROTATED_W'(1 << (TWIDDLE_FRACTION - 1)))
                                                >>> TWIDDLE_FRACTION);
        end
      end
    end
  end

  // Stage B, first butterflies over s2
  logic signed [HALF_B_W-1:0] half_b_re_r[RADIX][RADIX];
  logic signed [HALF_B_W-1:0] half_b_im_r[RADIX][RADIX];

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      for (int k1 = 0; k1 < RADIX; k1++) begin
        half_b_re_r[k1][0] <= HALF_B_W'(twiddled_re_r[0][k1]) + HALF_B_W'(twiddled_re_r[2][k1]);
        half_b_im_r[k1][0] <= HALF_B_W'(twiddled_im_r[0][k1]) + HALF_B_W'(twiddled_im_r[2][k1]);
        half_b_re_r[k1][1] <= HALF_B_W'(twiddled_re_r[0][k1]) - HALF_B_W'(twiddled_re_r[2][k1]);
        half_b_im_r[k1][1] <= HALF_B_W'(twiddled_im_r[0][k1]) - HALF_B_W'(twiddled_im_r[2][k1]);
        half_b_re_r[k1][2] <= HALF_B_W'(twiddled_re_r[1][k1]) + HALF_B_W'(twiddled_re_r[3][k1]);
        half_b_im_r[k1][2] <= HALF_B_W'(twiddled_im_r[1][k1]) + HALF_B_W'(twiddled_im_r[3][k1]);
        half_b_re_r[k1][3] <= HALF_B_W'(twiddled_re_r[1][k1]) - HALF_B_W'(twiddled_re_r[3][k1]);
        half_b_im_r[k1][3] <= HALF_B_W'(twiddled_im_r[1][k1]) - HALF_B_W'(twiddled_im_r[3][k1]);
      end
    end
  end

  // Stage B, second butterflies give X[k1 + 4 k2]
  logic signed [FFT_W-1:0] fft_re_r[ACQ_BINS];
  logic signed [FFT_W-1:0] fft_im_r[ACQ_BINS];

  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      for (int k1 = 0; k1 < RADIX; k1++) begin
        fft_re_r[k1] <= FFT_W'(half_b_re_r[k1][0]) + FFT_W'(half_b_re_r[k1][2]);
        fft_im_r[k1] <= FFT_W'(half_b_im_r[k1][0]) + FFT_W'(half_b_im_r[k1][2]);
        fft_re_r[8+k1] <= FFT_W'(half_b_re_r[k1][0]) - FFT_W'(half_b_re_r[k1][2]);
        fft_im_r[8+k1] <= FFT_W'(half_b_im_r[k1][0]) - FFT_W'(half_b_im_r[k1][2]);
        fft_re_r[4+k1] <= FFT_W'(half_b_re_r[k1][1]) + FFT_W'(half_b_im_r[k1][3]);
        fft_im_r[4+k1] <= FFT_W'(half_b_im_r[k1][1]) - FFT_W'(half_b_re_r[k1][3]);
        fft_re_r[12+k1] <= FFT_W'(half_b_re_r[k1][1]) - FFT_W'(half_b_im_r[k1][3]);
        fft_im_r[12+k1] <= FFT_W'(half_b_im_r[k1][1]) + FFT_W'(half_b_re_r[k1][3]);
      end
    end
  end

  assign o_fft_valid = valid_r[FFT_STAGE-1];
  assign o_fft_tag = tag_r[FFT_STAGE-1];
  assign o_fft_re = fft_re_r;
  assign o_fft_im = fft_im_r;

  // Squares
  logic [ENERGY_SUM_W-1:0] square_re_r[ACQ_BINS];
  logic [ENERGY_SUM_W-1:0] square_im_r[ACQ_BINS];

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      for (int k = 0; k < ACQ_BINS; k++) begin
        square_re_r[k] <= $unsigned(SQUARE_W'(fft_re_r[k]) * SQUARE_W'(fft_re_r[k]));
        square_im_r[k] <= $unsigned(SQUARE_W'(fft_im_r[k]) * SQUARE_W'(fft_im_r[k]));
      end
    end
  end

  // Magnitude squared
  logic [ENERGY_SUM_W-1:0] power_r[ACQ_BINS];

  always_ff @(posedge i_clk) begin
    if (valid_r[7]) begin
      for (int k = 0; k < ACQ_BINS; k++) power_r[k] <= square_re_r[k] + square_im_r[k];
    end
  end

  // Add half an output step
  logic [ENERGY_SUM_W-1:0] half_step;
  logic [ENERGY_SUM_W-1:0] rounded_r [ACQ_BINS];

  assign half_step = (i_mag_shift == 5'd0) ? '0 : ENERGY_SUM_W'(1'b1) << (i_mag_shift - 5'd1);

  always_ff @(posedge i_clk) begin
    if (valid_r[8]) begin
      for (int k = 0; k < ACQ_BINS; k++) rounded_r[k] <= power_r[k] + half_step;
    end
  end

  // Scale and saturate to 16 bits
  logic [ENERGY_SUM_W-1:0] scaled  [ACQ_BINS];
  logic [  ACQ_CELL_W-1:0] energy_r[ACQ_BINS];

  always_comb begin
    for (int k = 0; k < ACQ_BINS; k++) scaled[k] = rounded_r[k] >> i_mag_shift;
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[9]) begin
      for (int k = 0; k < ACQ_BINS; k++) begin
        energy_r[k] <= (|scaled[k][ENERGY_SUM_W-1:ACQ_CELL_W]) ? ENERGY_MAX :
            scaled[k][ACQ_CELL_W-1:0];
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_tag = tag_r[STAGES-1];
  assign o_energy = energy_r;

`ifndef SYNTHESIS
  // Rounded twiddle outputs must fit stage B without wrapping
  logic twiddle_fits;

  always_comb begin
    twiddle_fits = 1'b1;
    for (int s2 = 0; s2 < RADIX; s2++) begin
      for (int k1 = 0; k1 < RADIX; k1++) begin
        if ((rotated_re_r[s2][k1] >>> (TWIDDLE_FRACTION + DFT_B_IN_W - 2)) > 1 ||
            (rotated_re_r[s2][k1] >>> (TWIDDLE_FRACTION + DFT_B_IN_W - 2)) < -2 ||
            (rotated_im_r[s2][k1] >>> (TWIDDLE_FRACTION + DFT_B_IN_W - 2)) > 1 ||
            (rotated_im_r[s2][k1] >>> (TWIDDLE_FRACTION + DFT_B_IN_W - 2)) < -2) begin
          twiddle_fits = 1'b0;
        end
      end
    end
  end

  a_twiddle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[3] |-> twiddle_fits)
  else $error("snf_acq_fft: twiddled value outside %0d bits", DFT_B_IN_W);

  a_energy_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {energy_r[0], energy_r[ACQ_BINS-1]}
  ))
  else $error("snf_acq_fft: X on the energy output");
`endif

endmodule
