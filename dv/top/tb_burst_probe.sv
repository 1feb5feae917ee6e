// Burst end probe

module tb_burst_probe
  import snf_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic           [       INDEX_W-1:0] i_index,
    input channel_state_e                      i_state,
    input logic           [      FINGER_W-1:0] i_main_finger,
    input finger_status_t [   NUM_FINGERS-1:0] i_finger_status,
    input logic           [         SEQ_W-1:0] i_seq,
    input logic           [DATA_SYMBOLS_W-1:0] i_data_symbols,
    input logic                                i_uw_found,
    input logic                                i_data_last,
    input logic                                i_stamp_done,
    input logic                                i_framed,
    input logic           [   NUM_FINGERS-1:0] i_past_end,
    input logic                                i_tail_clear,
    input logic                                i_snr_done,
    input burst_event_t                        i_event,
    input report_word_t                        i_report
);

  // Print the steps from the last data decision to the return to SEARCH with +burst_trace=1
  int trace = 0;
  bit ending = 0;
  bit framed_seen = 0;
  bit stamp_seen = 0;
  bit tail_seen = 0;
  bit end_seen = 0;
  bit snr_seen = 0;
  logic [NUM_FINGERS-1:0] past_seen = '0;
  longint start_cycle = 0;
  longint edge_cycle = 0;
  longint edge_index = 0;
  bit edge_seen = 0;
  longint cycle = 0;

  initial if (!$value$plusargs("burst_trace=%d", trace)) trace = 0;

  function automatic void show(string what);
    if (trace != 0)
      $display(
          "[%0t] burst end step, burst %0d, sample %0d, +%0d cycles: %s",
          $time,
          i_seq,
          longint'(i_index),
          cycle - start_cycle,
          what
      );
  endfunction

  always @(negedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      ending = 0;
    end else begin
      // Main finger at the end of the last data symbol
      if (i_uw_found) edge_seen = 0;
      if (!edge_seen && i_finger_status[i_main_finger].chip_valid &&
          i_finger_status[i_main_finger].sym_start &&
          i_finger_status[i_main_finger].sym_index == SYM_INDEX_W'(i_data_symbols)) begin
        edge_seen  = 1;
        edge_cycle = cycle;
        edge_index = longint'(i_index);
      end

      // Last data decision starts the watch
      if (i_data_last) begin
        ending      = 1;
        start_cycle = cycle;
        framed_seen = 0;
        stamp_seen  = 0;
        tail_seen   = 0;
        end_seen    = 0;
        snr_seen    = 0;
        past_seen   = '0;
        show($sformatf("last data decision, main finger %0d", i_main_finger));
        if (edge_seen)
          show($sformatf(
               "main finger entered symbol %0d at sample %0d, %0d cycles before",
               i_data_symbols,
               edge_index,
               cycle - edge_cycle
               ));
        for (int f = 0; f < NUM_FINGERS; f++)
        if (i_finger_status[f].active)
          show($sformatf(
               "finger %0d at symbol %0d chip %0d",
               f,
               i_finger_status[f].sym_index,
               i_finger_status[f].chip_in_sym
               ));
      end

      // Steps of the hold
      if (ending) begin
        if (i_stamp_done && !stamp_seen) begin
          stamp_seen = 1;
          show("stamp done");
        end
        if (i_framed && !framed_seen) begin
          framed_seen = 1;
          show("main finger framed");
        end
        for (int f = 0; f < NUM_FINGERS; f++)
        if (i_past_end[f] && !past_seen[f]) begin
          past_seen[f] = 1'b1;
          show($sformatf("finger %0d past the last data chip", f));
        end
        if (i_tail_clear && !tail_seen) begin
          tail_seen = 1;
          show("tail clear");
        end
        if (i_snr_done && cycle > start_cycle + 1 && !snr_seen) begin
          snr_seen = 1;
          show("SNR done");
        end
        if (|{i_event.complete, i_event.truncated, i_event.aborted, i_event.uw_miss} && !end_seen) begin
          end_seen = 1;
          show("end event");
        end
        if (i_report.valid && i_report.last) show("last report word");
        if (end_seen && i_state == CH_SEARCH) begin
          show("SEARCH");
          ending = 0;
        end
      end
    end
  end

endmodule

bind snf_burst tb_burst_probe u_burst_probe (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_index        (i_index),
    .i_state        (i_state),
    .i_main_finger  (i_main_finger),
    .i_finger_status(i_finger_status),
    .i_seq          (o_seq),
    .i_data_symbols (i_cfg.data_symbols),
    .i_uw_found     (o_event.uw_found),
    .i_data_last    (data_last),
    .i_stamp_done   (stamp_done),
    .i_framed       (framed),
    .i_past_end     (past_end),
    .i_tail_clear   (tail_clear),
    .i_snr_done     (snr_done),
    .i_event        (o_event),
    .i_report       (o_report)
);
