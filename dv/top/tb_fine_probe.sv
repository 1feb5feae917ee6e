// Fine timing dump for replay

module tb_fine_probe
  import snf_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic          [       SF_W-1:0] i_sf,
    input logic                            i_dqpsk,
    input logic signed   [    ANGLE_W-1:0] i_afc_phase,
    input logic                            i_burst_start,
    input logic                            i_chip_valid,
    input logic          [       SF_W-1:0] i_chip_in_sym,
    input logic          [SYM_INDEX_W-1:0] i_sym_index,
    input sample_t                         i_chip,
    input hyp_decision_t                   i_hyp,
    input logic          [            1:0] i_hyp_turn,
    input logic                            i_measure,
    input logic          [      HYP_W-1:0] i_measure_hyp,
    input logic signed   [       SF_W-3:0] i_measure_value,
    input logic                            i_select,
    input logic          [      HYP_W-1:0] i_winner,
    input logic                            i_estimate_valid,
    input logic          [      HYP_W-1:0] i_estimate_hyp,
    input logic signed   [       SF_W-3:0] i_estimate,
    input logic                            i_command_valid,
    input logic signed   [         SF_W:0] i_command_delta,
    input logic signed   [SYM_INDEX_W-1:0] i_command_offset
);

  // Open fine.txt in the test folder when +fine_dump=1 is given. Only one
  // burst is written, because the checker replays one search. It is the
  // first unless +fine_burst=N names another, counted from 1.
  int file = 0;
  longint cycle = 0;
  int bursts = 0;
  int chosen = 1;

  initial begin
    int number;
    string dir;
    if (!$value$plusargs("fine_dump=%d", number)) number = 0;
    if (!$value$plusargs("fine_burst=%d", chosen)) chosen = 1;
    if (!$value$plusargs("dir=%s", dir)) dir = "./";
    if (dir.len() > 0 && dir.substr(dir.len() - 1, dir.len() - 1) != "/") dir = {dir, "/"};
    if (number != 0) begin
      file = $fopen({dir, "fine.txt"}, "w");
      if (file == 0) $fatal(1, "tb_fine_probe: cannot write %sfine.txt", dir);
      $display("tb_fine_probe: writing %sfine.txt", dir);
    end
  end

  final begin
    if (file != 0) $fclose(file);
  end

  always @(negedge i_clk) begin
    cycle++;
    if (file != 0 && i_rst_n) begin
      if (i_burst_start) begin
        bursts++;
        if (bursts == chosen) begin
          $fdisplay(file, "config %0d %0d %0d", int'(i_sf), int'(i_dqpsk), int'(i_afc_phase));
        end
      end
      if (bursts == chosen) begin
        if (i_chip_valid) begin
          $fdisplay(file, "chip %0d %0d %0d %0d %0d %0d", cycle, int'(i_chip_in_sym),
                    int'(i_sym_index), int'(i_chip.re), int'(i_chip.im), int'(i_afc_phase));
        end
        if (i_hyp.valid) begin
          $fdisplay(file, "turn %0d %0d %0d %0d %0d", cycle, int'(i_hyp.hyp),
                    int'(i_hyp.sym_index), int'(i_hyp_turn), int'(i_afc_phase));
        end
        if (i_measure) begin
          $fdisplay(file, "measure %0d %0d %0d", cycle, int'(i_measure_hyp), int'(i_measure_value));
        end
        if (i_select) $fdisplay(file, "select %0d %0d", cycle - 1, int'(i_winner));
        if (i_estimate_valid) begin
          $fdisplay(file, "estimate %0d %0d %0d", cycle, int'(i_estimate_hyp), int'(i_estimate));
        end
        if (i_command_valid) begin
          $fdisplay(file, "command %0d %0d %0d", cycle, int'(i_command_delta),
                    int'(i_command_offset));
        end
      end
    end
  end

endmodule

bind snf_symbol tb_fine_probe u_fine_probe (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_sf            (i_cfg.sf),
    .i_dqpsk         (i_cfg.dqpsk),
    .i_afc_phase     (i_afc_phase),
    .i_burst_start   (burst_start),
    .i_chip_valid    (u_hyp.i_chip_valid && u_hyp.searching_r && !u_hyp.uw_mode_r),
    .i_chip_in_sym   (u_hyp.i_chip_in_sym),
    .i_sym_index     (u_hyp.i_sym_index),
    .i_chip          (u_hyp.i_chip),
    .i_hyp           (o_hyp),
    .i_hyp_turn      (hyp_turn),
    .i_measure       (u_hyp.u_fine.measure),
    .i_measure_hyp   (u_hyp.u_fine.turn_hyp_r),
    .i_measure_value (u_hyp.u_fine.history_in),
    .i_select        (u_hyp.scan_r && u_hyp.scan_hyp_r == 1),
    .i_winner        (u_hyp.winner_r),
    .i_estimate_valid(u_hyp.estimate_valid),
    .i_estimate_hyp  (u_hyp.estimate_hyp_r),
    .i_estimate      (u_hyp.estimate),
    .i_command_valid (u_hyp.o_command_valid),
    .i_command_delta (u_hyp.o_command_delta),
    .i_command_offset(u_hyp.o_command_offset)
);
