// Boundary bank dump for replay

module tb_bank_probe
  import snf_pkg::*;
(
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input logic                                              i_clear,
    input logic        [          SF_W-1:0]                  i_sf,
    input logic                                              i_dqpsk,
    input logic        [DATA_SYMBOLS_W-1:0]                  i_data_symbols,
    input logic signed [       ANGLE_W-1:0]                  i_afc_phase,
    input logic        [   NUM_FINGERS-1:0]                  i_follow,
    input sample_t     [   NUM_FINGERS-1:0]                  i_chip,
    input logic        [   NUM_FINGERS-1:0][       SF_W-1:0] i_chip_in_sym,
    input logic        [   NUM_FINGERS-1:0][SYM_INDEX_W-1:0] i_sym_index,
    input logic        [      FINGER_W-1:0]                  i_reference,
    input logic        [   NUM_FINGERS-1:0]                  i_locked,
    input logic                                              i_decide_valid,
    input logic        [   SYM_INDEX_W-1:0]                  i_decide_index,
    input logic signed [       ANGLE_W-1:0]                  i_decide_phase,
    input logic                                              i_step_valid,
    input logic        [   NUM_FINGERS-1:0]                  i_waiting,
    input logic        [   NUM_FINGERS-1:0]                  i_armed,
    input logic                                              i_early,
    input logic                                              i_frame,
    input logic        [               5:0]                  i_best,
    input logic        [               4:0]                  i_width,
    input logic        [   NUM_FINGERS-1:0]                  i_dir_valid,
    input logic        [   NUM_FINGERS-1:0][            3:0] i_dir_slot,
    input logic signed [   NUM_FINGERS-1:0][            7:0] i_dir_re,
    input logic signed [   NUM_FINGERS-1:0][            7:0] i_dir_im,
    input logic        [   NUM_FINGERS-1:0][            3:0] i_dir_shift,
    input logic                                              i_command_valid,
    input logic signed [            SF_W:0]                  i_command_delta
);

  // Open bank.txt in the test folder when +bank_dump=1 is given
  int file = 0;
  longint cycle = 0;
  int last_cis[NUM_FINGERS] = '{default: -1};
  int last_index[NUM_FINGERS] = '{default: 0};
  bit [NUM_FINGERS-1:0] started = '0;
  bit [NUM_FINGERS-1:0] waiting = '0;
  bit [NUM_FINGERS-1:0] unlocked = '0;

  initial begin
    int number;
    string dir;
    if (!$value$plusargs("bank_dump=%d", number)) number = 0;
    if (!$value$plusargs("dir=%s", dir)) dir = "./";
    if (dir.len() > 0 && dir.substr(dir.len() - 1, dir.len() - 1) != "/") dir = {dir, "/"};
    if (number != 0) begin
      file = $fopen({dir, "bank.txt"}, "w");
      if (file == 0) $fatal(1, "tb_bank_probe: cannot write %sbank.txt", dir);
      $display("tb_bank_probe: writing %sbank.txt", dir);
    end
  end

  final begin
    if (file != 0) $fclose(file);
  end

  // Write the inputs and decisions of the bank in the order the model takes
  // them, sampled on the falling edge
  always @(negedge i_clk) begin
    cycle++;
    if (!i_rst_n) last_cis = '{default: -1};
    if (file != 0 && i_rst_n) begin
      // Give the configuration with every burst, as it stands at its start
      if (i_clear) begin
        $fdisplay(file, "config %0d %0d %0d", int'(i_sf), int'(i_dqpsk), int'(i_data_symbols));
        $fdisplay(file, "burst %0d", cycle);
        started  = '0;
        unlocked = '0;
        // The bank forgets the previous chip of every finger with the clear
        last_cis = '{default: -1};
      end

      // The bank waits from the cycle after uw_found, so dump its register
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (i_waiting[f] && !waiting[f]) begin
          $fdisplay(file, "uw %0d %0d %0d", cycle, f, int'(f == int'(i_reference)));
        end
      end
      waiting = i_waiting;

      // Unlock of a finger the bank follows, before this cycle's chips. The
      // clear cycle still shows the flags of the burst before.
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (!i_clear && (i_waiting[f] || i_armed[f]) && !i_locked[f] && !unlocked[f]) begin
          $fdisplay(file, "unlock %0d %0d", cycle, f);
          unlocked[f] = 1'b1;
        end
      end
      if (i_decide_valid) begin
        $fdisplay(file, "decide %0d %0d %0d %0d", cycle, int'(i_decide_index),
                  int'(i_decide_phase), int'(i_afc_phase));
      end

      // Chips of every finger the bank takes. A chip in the clear cycle
      // leaves nothing in the bank.
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (!i_follow[f] || i_clear) continue;
        if (i_waiting[f] || i_armed[f]) begin
          if (!started[f] && last_cis[f] >= 0) begin
            $fdisplay(file, "before %0d %0d %0d", f, last_cis[f], last_index[f]);
          end
          started[f] = 1'b1;
          $fdisplay(file, "chip %0d %0d %0d %0d %0d %0d %0d", cycle, f, int'(i_chip_in_sym[f]),
                    int'(i_sym_index[f]), int'(i_chip[f].re), int'(i_chip[f].im),
                    int'(i_afc_phase));
        end
        last_cis[f]   = int'(i_chip_in_sym[f]);
        last_index[f] = int'(i_sym_index[f]);
      end
      for (int f = 0; f < NUM_FINGERS; f++) begin
        if (i_dir_valid[f]) begin
          $fdisplay(file, "dir %0d %0d %0d %0d %0d %0d", cycle, f, int'(i_dir_slot[f]),
                    int'($signed(i_dir_re[f])), int'($signed(i_dir_im[f])), int'(i_dir_shift[f]));
        end
      end
      if (i_step_valid) $fdisplay(file, "step %0d 0", cycle);
      if (i_early) $fdisplay(file, "early %0d %0d", cycle, int'(i_best) - int'(i_width));
      if (i_frame) $fdisplay(file, "frame %0d %0d", cycle, int'(i_best) - int'(i_width));
      if (i_command_valid) $fdisplay(file, "command %0d %0d", cycle, int'(i_command_delta));
    end
  end

endmodule

bind snf_symbol_bank tb_bank_probe u_bank_probe (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (i_clear),
    .i_sf           (i_sf),
    .i_dqpsk        (i_dqpsk),
    .i_data_symbols (i_data_symbols),
    .i_afc_phase    (i_afc_phase),
    .i_follow       (follow),
    .i_chip         (i_chip),
    .i_chip_in_sym  (i_chip_in_sym),
    .i_sym_index    (i_sym_index),
    .i_reference    (reference),
    .i_locked       (i_locked),
    .i_decide_valid (i_decide_valid),
    .i_decide_index (i_decide_index),
    .i_decide_phase (i_decide_phase),
    .i_step_valid   (i_step_valid),
    .i_waiting      (waiting),
    .i_armed        (armed),
    .i_early        (early_ready),
    .i_frame        (frame_ready && !sent_r),
    .i_best         (result_at_r),
    .i_width        (width_r),
    .i_dir_valid    (dir_valid),
    .i_dir_slot     (dir_slot),
    .i_dir_re       (dir_re),
    .i_dir_im       (dir_im),
    .i_dir_shift    (dir_scale),
    .i_command_valid(o_command_valid),
    .i_command_delta(o_command_delta)
);
