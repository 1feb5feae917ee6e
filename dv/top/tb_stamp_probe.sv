// Time stamp probe

module tb_stamp_probe
  import snf_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_clear,
    input logic                              i_arm,
    input logic                              i_gap,
    input logic                              i_freeze,
    input finger_status_t                    i_status,
    input logic           [    FINGER_W-1:0] i_main,
    input logic                              i_take,
    input logic                              i_take_base,
    input logic           [            24:0] i_count,
    input logic                              i_span_ready,
    input logic           [            23:0] i_delta,
    input logic                              i_valid,
    input logic           [     STAMP_W-1:0] i_stamp,
    input logic           [      FINE_W-1:0] i_fine,
    input logic           [CODE_PHASE_W-1:0] i_phase
);

  // Print the chips taken, the period records and the results with +stamp_trace=1
  int trace = 0;
  logic [STAMP_W-1:0] stamp_seen = '0;
  logic [CODE_PHASE_W-1:0] phase_seen = '0;
  bit valid_seen = 0;
  bit gap_seen = 0;
  bit record_seen = 0;
  logic [7:0] lock_seen = '0;

  initial if (!$value$plusargs("stamp_trace=%d", trace)) trace = 0;

  always @(negedge i_clk) begin
    if (trace != 0 && i_rst_n) begin
      if (i_arm) $display("[%0t] stamp: arm, main finger %0d", $time, i_main);
      if (i_gap != gap_seen) $display("[%0t] stamp: gap %0d", $time, i_gap);
      gap_seen = i_gap;
      if (i_status.lock_count != lock_seen)
        $display("[%0t] stamp: lock count %0d", $time, i_status.lock_count);
      lock_seen = i_status.lock_count;
      if (i_take)
        $display(
            "[%0t] stamp: take%s symbol %0d chip %0d, count %0d, chip index %0d fine %0d code phase %0d lock %0d",
            $time,
            i_take_base ? " base" : "",
            i_status.sym_index,
            i_status.chip_in_sym,
            i_take_base ? 0 : i_count + 1,
            longint'(i_status.chip_index),
            int'($signed(
                i_status.fine
            )),
            i_status.code_phase,
            i_status.lock_count
        );
      if (record_seen) $display("[%0t] stamp: period record, delta %0d", $time, i_delta);
      record_seen = i_span_ready;
      if (i_valid && (!valid_seen || i_stamp != stamp_seen || i_phase != phase_seen))
        $display(
            "[%0t] stamp: result stamp %0d fine %0d code phase %0d%s",
            $time,
            longint'(i_stamp),
            int'($signed(
                i_fine
            )),
            i_phase,
            i_freeze ? " (frozen)" : ""
        );
      valid_seen = i_valid;
      stamp_seen = i_stamp;
      phase_seen = i_phase;
      if (i_clear) valid_seen = 0;
    end
  end

endmodule

bind snf_burst_stamp tb_stamp_probe u_stamp_probe (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_clear     (i_clear),
    .i_arm       (i_arm),
    .i_gap       (i_gap),
    .i_freeze    (i_freeze),
    .i_status    (i_status),
    .i_main      (i_main),
    .i_take      (take),
    .i_take_base (take_base),
    .i_count     (chip_count_r),
    .i_span_ready(span_ready_r),
    .i_delta     (delta_r),
    .i_valid     (o_valid),
    .i_stamp     (o_stamp),
    .i_fine      (o_fine),
    .i_phase     (o_phase)
);
