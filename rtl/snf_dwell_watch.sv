// Lock and burst watch of the channel

module snf_dwell_watch
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Channel
    input logic                          i_enable,
    input channel_state_e                i_state,
    input logic                          i_releasing,
    input logic                          i_releasing_to_idle,
    input logic                          i_in_track_steps,
    input logic                          i_lock_seen,
    input logic           [FINGER_W-1:0] i_main,
    input logic                          i_main_moved,
    input logic           [        15:0] i_reacq_timeout,
    input logic           [         7:0] i_lock_max,

    // Fingers and burst framing
    /* verilator lint_off UNUSEDSIGNAL */
    input finger_status_t [NUM_FINGERS-1:0] i_finger_status,
    input burst_event_t                     i_burst_event,
    /* verilator lint_on UNUSEDSIGNAL */

    // Exits of this cycle, and the REACQ timeout
    output logic o_any_locked,
    output logic o_any_held,
    output logic o_go_idle,
    output logic o_go_end,
    output logic o_go_lock_loss,
    output logic o_go_reacq,
    output logic o_go_release,
    output logic o_reacq_timeout
);

  localparam int REACQ_COUNT_W = 16;

  logic [  NUM_FINGERS-1:0] finger_locked;
  logic [  NUM_FINGERS-1:0] finger_held;
  logic [              8:0] start_count;
  logic                     moved_held;
  logic                     all_lost;
  logic                     burst_end;
  logic                     tracking;
  logic                     watching;
  logic                     main_symbol;
  logic [REACQ_COUNT_W-1:0] reacq_count_r;
  logic                     reacq_expired_r;

  // A finger holds its path once its lock count has reached LOCK_MAX. A finger on noise or one
  // just assigned is locked for a few tests, but it does not get there. A main finger that a fade
  // check moved onto a strong path holds it once its count has risen above the starting value.
  for (genvar f = 0; f < NUM_FINGERS; f++) begin : g_locked
    assign finger_locked[f] = i_finger_status[f].active && i_finger_status[f].locked;
    assign finger_held[f]   = finger_locked[f] && (i_finger_status[f].lock_count >= i_lock_max);
  end

  assign o_any_locked = |finger_locked;
  assign start_count = 9'((9'(i_lock_max) + 9'd1) >> 1);
  assign moved_held = i_main_moved && finger_locked[i_main] &&
      (9'(i_finger_status[i_main].lock_count) > start_count);
  assign o_any_held = |finger_held || moved_held;
  assign all_lost = i_lock_seen && !o_any_locked;
  assign burst_end = i_burst_event.complete || i_burst_event.uw_miss ||
      i_burst_event.truncated || i_burst_event.aborted;
  assign tracking = (i_state == CH_TRACK) || (i_state == CH_REACQ);
  assign main_symbol = i_finger_status[i_main].chip_valid && i_finger_status[i_main].sym_start;

  // Pick the exit that wins this cycle
  assign watching = (i_state == CH_TRACK) && !i_releasing && i_in_track_steps && all_lost;
  assign o_go_idle = !i_enable && (i_state != CH_IDLE) && !i_releasing_to_idle;
  assign o_go_end = !o_go_idle && tracking && burst_end && !i_releasing;
  assign o_go_lock_loss = !o_go_idle && !o_go_end && watching && !i_burst_event.in_burst;
  assign o_go_reacq = !o_go_idle && !o_go_end && watching && i_burst_event.in_burst &&
      !i_burst_event.ending;
  assign o_go_release = o_go_idle || o_go_end || o_go_lock_loss;

  // Count the main finger's symbols in REACQ with no finger locked since a finger last held the path
  // The count is not restarted at an entry to REACQ, because TRACK is entered only on a held path.
  // It waits while a finger is locked, so a path that comes back is not cut off while its lock
  // count climbs to LOCK_MAX, and a lock on noise only delays the timeout.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reacq_count_r   <= '0;
      reacq_expired_r <= 1'b0;
    end else begin
      if (!tracking || o_any_held) begin
        reacq_count_r   <= '0;
        reacq_expired_r <= 1'b0;
      end else if (i_state == CH_REACQ && !reacq_expired_r) begin
        if (main_symbol && !o_any_locked) reacq_count_r <= reacq_count_r + 1'b1;
        if (o_reacq_timeout) reacq_expired_r <= 1'b1;
      end
    end
  end

  assign o_reacq_timeout = (i_state == CH_REACQ) && !reacq_expired_r &&
      (reacq_count_r >= i_reacq_timeout);

`ifndef SYNTHESIS
  a_one_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_go_release && o_go_reacq))
  else $error("snf_dwell_watch: release and REACQ in one cycle");

  a_held_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_any_held |-> o_any_locked)
  else $error("snf_dwell_watch: a finger holds the path without lock");
`endif

endmodule
