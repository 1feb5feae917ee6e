// Acquisition command slot and open runs

module snf_dwell_runs
  import snf_pkg::*;
#(
    localparam int DUE_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests from channel control
    input  logic     i_load,
    input  acq_cmd_t i_cmd,
    input  logic     i_abort,
    output logic     o_waiting,
    output logic     o_idle,
    output logic     o_open,

    // Acquisition engine
    output acq_cmd_t    o_acq_cmd,
    output logic        o_acq_cmd_valid,
    input  logic        i_acq_cmd_ready,
    output logic        o_acq_abort,
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_result_t i_acq_result
    /* verilator lint_on UNUSEDSIGNAL */
);

  acq_cmd_t             cmd_r;
  logic                 valid_r;
  logic                 abort_r;
  logic                 abort_pending_r;
  logic                 stream_open_r;
  logic                 search_due_r;
  logic     [DUE_W-1:0] due_r;
  logic                 accept;
  logic                 ends;
  logic                 closes;

  assign accept = valid_r && i_acq_cmd_ready;

  // A result ends a run unless it is a round of a stream
  assign ends   = i_acq_result.done && (i_acq_result.mode != ACQ_RUN_SEARCH || search_due_r);
  assign closes = ends && (due_r == DUE_W'(1)) && !stream_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r           <= '0;
      valid_r         <= 1'b0;
      abort_r         <= 1'b0;
      abort_pending_r <= 1'b0;
      stream_open_r   <= 1'b0;
      search_due_r    <= 1'b0;
      due_r           <= '0;
    end else begin
      abort_r <= 1'b0;

      // Count the runs a result still has to close
      if (ends && due_r != '0) due_r <= due_r - 1'b1;
      if (ends && i_acq_result.mode == ACQ_RUN_SEARCH) search_due_r <= 1'b0;

      // Take a command into the engine, where it runs or waits behind the open run
      if (accept) begin
        valid_r <= 1'b0;
        if (abort_pending_r) begin
          abort_pending_r <= 1'b0;
          abort_r         <= 1'b1;
        end else if (cmd_r.stream) begin
          stream_open_r <= 1'b1;
        end else begin
          stream_open_r <= 1'b0;
          due_r         <= due_r + 1'b1 - DUE_W'(ends && due_r != '0);
          if (cmd_r.mode == ACQ_RUN_SEARCH) search_due_r <= 1'b1;
        end
      end

      if (i_load) begin
        valid_r <= 1'b1;
        cmd_r   <= i_cmd;
      end

      // Stop the open run at once, or a waiting command as soon as it is taken
      if (i_abort) begin
        if (valid_r && !accept) begin
          abort_pending_r <= 1'b1;
        end else if (accept || (o_open && !closes)) begin
          abort_r <= 1'b1;
        end
      end

      // An abort closes every run
      if (abort_r) begin
        stream_open_r <= 1'b0;
        search_due_r  <= 1'b0;
        due_r         <= '0;
      end
    end
  end

  assign o_open          = stream_open_r || (due_r != '0);
  assign o_waiting       = valid_r;
  assign o_idle          = !o_open && !valid_r && !abort_r && !abort_pending_r;
  assign o_acq_cmd       = cmd_r;
  assign o_acq_cmd_valid = valid_r;
  assign o_acq_abort     = abort_r;

`ifndef SYNTHESIS
  a_acq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_acq_cmd_valid && !i_acq_cmd_ready |=> o_acq_cmd_valid && $stable(
      o_acq_cmd
  ))
  else $error("snf_dwell_runs: acquisition command dropped or changed before ready");

  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !valid_r)
  else $error("snf_dwell_runs: command loaded into a full slot");

  a_abort_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_abort |-> !o_acq_cmd_valid)
  else $error("snf_dwell_runs: abort while a command waits");

  a_queue_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due_r != '1)
  else $error("snf_dwell_runs: more than two runs open");
`endif

endmodule
