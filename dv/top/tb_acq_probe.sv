// Acquisition input probe

module tb_acq_probe
  import snf_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic        [      FREQ_W-1:0] i_freq,
    input logic        [     INDEX_W-1:0] i_freq_index,
    input logic                           i_valid,
    input sample_t                        i_sample,
    input logic        [     INDEX_W-1:0] i_index,
    input logic        [             3:0] i_in_shift,
    input logic                           i_dwell_begin,
    input logic        [     INDEX_W-1:0] i_dwell_start,
    input logic        [CODE_PHASE_W-1:0] i_ref_phase,
    input logic                           i_segment_valid,
    input logic        [    OFFSET_W-1:0] i_segment_offset,
    input logic signed [            10:0] i_segment_re    [ACQ_SEGMENTS],
    input logic signed [            10:0] i_segment_im    [ACQ_SEGMENTS]
);

  // Write acq_dump.txt in the test folder with +acq_dump=1: the carrier word when it changes (w),
  // every filter input sample (x), the requantization shift from the sample it applies to (s), the
  // start and reference phase of every dwell (d) and the first two segment sums of every
  // evaluation (g), for dv/model/handoff_cell.py
  int dump = 0;
  string dir = "";
  int file = 0;
  int shift = -1;
  logic [FREQ_W-1:0] word = '0;
  bit word_seen = 0;

  initial begin
    if (!$value$plusargs("acq_dump=%d", dump)) dump = 0;
    if (!$value$plusargs("dir=%s", dir)) dir = "";
    if (dump != 0) begin
      file = $fopen({dir, "acq_dump.txt"}, "w");
      if (file == 0) $error("tb_acq_probe: cannot write %sacq_dump.txt", dir);
    end
  end

  always @(posedge i_clk) begin
    if (file != 0 && i_rst_n) begin
      logic signed [SAMPLE_W-1:0] sample_re;
      logic signed [SAMPLE_W-1:0] sample_im;
      sample_re = i_sample.re;
      sample_im = i_sample.im;

      // Note the carrier word
      if (!word_seen || i_freq != word) begin
        $fdisplay(file, "w %0d %0d", i_freq_index, $signed(i_freq));
        word = i_freq;
        word_seen = 1;
      end

      // Write the sample and its shift
      if (i_valid) begin
        $fdisplay(file, "x %0d %0d %0d", i_index, sample_re, sample_im);
        if (int'(i_in_shift) != shift) begin
          shift = int'(i_in_shift);
          $fdisplay(file, "s %0d %0d", i_index, shift);
        end
      end

      // Write the dwell and the segment sums
      if (i_dwell_begin) $fdisplay(file, "d %0d %0d", i_dwell_start, i_ref_phase);
      if (i_segment_valid)
        $fdisplay(
            file,
            "g %0d %0d %0d %0d %0d",
            i_segment_offset,
            i_segment_re[0],
            i_segment_im[0],
            i_segment_re[1],
            i_segment_im[1]
        );
    end
  end

  final if (file != 0) $fclose(file);

endmodule

bind snf_top tb_acq_probe u_acq_probe (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_freq          (carrier_freq),
    .i_freq_index    (fe_index),
    .i_valid         (u_acq.in_valid_r),
    .i_sample        (u_acq.in_sample_r),
    .i_index         (u_acq.in_index_r),
    .i_in_shift      (u_acq.u_filter.i_in_shift),
    .i_dwell_begin   (u_acq.u_seq.dwell_begin),
    .i_dwell_start   (u_acq.eval_index),
    .i_ref_phase     (u_acq.ref_phase),
    .i_segment_valid (u_acq.filter_valid),
    .i_segment_offset(u_acq.filter_tag.offset),
    .i_segment_re    (u_acq.segment_re),
    .i_segment_im    (u_acq.segment_im)
);
