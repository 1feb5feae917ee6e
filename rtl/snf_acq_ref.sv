// Acquisition reference buffer

module snf_acq_ref
  import snf_pkg::*;
#(
    localparam int CHIPS_W = OFFSET_W + 1,
    localparam int PAIRS_W = OFFSET_W,
    localparam int PENDING_W = 6,
    localparam int ANCHOR_W = SF_W + 1,
    // Zero pairs shifted at once while at least this many are left
    localparam int WIDE_PAIRS = 4,
    localparam int SLOT_W = 4,
    localparam int SF_LOG_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Operations on the shadow copy
    input  logic                    i_load,
    input  logic [     CHIPS_W-1:0] i_load_length,
    input  logic [     CHIPS_W-1:0] i_load_live,
    input  logic                    i_advance,
    input  logic [     CHIPS_W-1:0] i_advance_chips,
    input  logic                    i_anchor,
    input  logic [    ANCHOR_W-1:0] i_anchor_min,
    input  logic [        SF_W-1:0] i_sf,
    input  logic                    i_swap,
    input  logic                    i_drop,
    input  logic [CODE_PHASE_W-1:0] i_period,
    output logic                    o_ready,

    // One symbol in every segment, slot i_slot of the 64/SF in a segment
    input logic                i_slots,
    input logic [  SLOT_W-1:0] i_slot,
    input logic [SF_LOG_W-1:0] i_sf_log,

    // Chips from one symbol boundary to the next, after an anchor
    output logic                o_anchor_valid,
    output logic [ANCHOR_W-1:0] o_anchor_chips,

    // Acquisition generator, of which only the epoch is used
    output logic       o_ref_req,
    input  ref_chips_t i_ref,
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_chip_t i_ref_code,
    /* verilator lint_on UNUSEDSIGNAL */

    // Active copy
    output logic [   ACQ_CHIPS-1:0] o_weight,
    output logic [   ACQ_CHIPS-1:0] o_mask,
    output logic [CODE_PHASE_W-1:0] o_phase,

    // Generator phase after the last chip fetched
    output logic [CODE_PHASE_W-1:0] o_fetched_epoch
);

  logic [     PAIRS_W-1:0] request_left_r;
  logic [     PAIRS_W-1:0] pad_left_r;
  logic [     CHIPS_W-1:0] live_left_r;
  logic [   PENDING_W-1:0] pending_r;
  logic                    drain_r;
  logic                    capture_r;
  logic                    advancing_r;
  logic [  CODE_PHASE_W:0] wrap_step_r;
  logic [   ACQ_CHIPS-1:0] shadow_weight_r;
  logic [   ACQ_CHIPS-1:0] shadow_mask_r;
  logic [CODE_PHASE_W-1:0] shadow_phase_r;
  logic [   ACQ_CHIPS-1:0] active_weight_r;
  logic [   ACQ_CHIPS-1:0] active_mask_r;
  logic [CODE_PHASE_W-1:0] active_phase_r;
  logic                    request_d_r;
  logic [CODE_PHASE_W-1:0] fetched_epoch_r;
  logic                    skip_r;
  logic                    request_r;
  logic [   PENDING_W-1:0] discard_r;
  logic [    ANCHOR_W-1:0] distance_r;
  logic [    ANCHOR_W-1:0] anchor_min_r;
  logic [     CHIPS_W-1:0] anchor_length_r;
  logic [     CHIPS_W-1:0] anchor_live_r;
  logic                    anchor_valid_r;
  logic [    ANCHOR_W-1:0] anchor_chips_r;
  logic [        SF_W-1:0] place_r;
  logic [        SF_W-1:0] sf_less_two_r;

  logic                    request;
  logic [     PAIRS_W-1:0] request_left_nxt;
  logic                    skip_nxt;
  logic                    arrive;
  logic                    pad;
  logic                    pad_any;
  logic                    pad_wide;
  logic                    shift;
  logic [             1:0] shift_chips;
  logic [             1:0] shift_live;
  logic [CODE_PHASE_W-1:0] phase_plus;
  logic [  CODE_PHASE_W:0] phase_wrapped;
  logic [   PENDING_W-1:0] pending_nxt;
  logic                    found;
  logic                    discard;
  logic [        SF_W-1:0] place_next;

  // Request two chips per cycle until the count is met, or while skipping to a symbol boundary.
  // The request is registered from the next count because in the same cycle it steps the
  // acquisition generator, whose state every other generator can copy.
  assign request = request_r;
  assign o_ref_req = request;

  // Stop the skip at the first symbol boundary far enough from the last one. The boundaries are
  // counted from the one the run was loaded on, not read from chip_in_sym, because a symbol phase
  // command moves the flags of GEN_ACQ during the run. After an odd move at an even SF no flagged
  // boundary would start a pair again.
  assign found = skip_r && !i_drop && (distance_r >= anchor_min_r) && (place_r == '0);

  // Step the place in the symbol by one pair
  assign place_next = (place_r >= sf_less_two_r) ? place_r - sf_less_two_r : place_r + SF_W'(2);

  // Keep arrivals, discard skipped pairs and what was in flight at a drop
  assign discard = i_ref.valid && (discard_r != '0);
  assign arrive = i_ref.valid && !drain_r && !i_drop && !discard;
  // Pad with zero chips behind the live ones, four pairs a cycle while they last
  assign pad_any = (request_left_r == '0) && (pending_r == '0) && (pad_left_r != '0) && !i_drop;
  assign pad_wide = pad_any && (pad_left_r >= PAIRS_W'(WIDE_PAIRS));
  assign pad = pad_any && !pad_wide;
  assign shift = arrive || pad;
  assign shift_chips = pad ? 2'b00 : i_ref.chips;
  assign shift_live = {live_left_r > CHIPS_W'(1), live_left_r != '0};

  assign pending_nxt = pending_r + PENDING_W'(request) - PENDING_W'(i_ref.valid);

  // Count the pairs left to request
  always_comb begin
    request_left_nxt = request_left_r;
    skip_nxt = skip_r;
    if (i_drop) begin
      request_left_nxt = '0;
      skip_nxt = 1'b0;
    end else if (found) begin
      request_left_nxt = PAIRS_W'(((anchor_live_r + CHIPS_W'(1)) >> 1) - CHIPS_W'(1));
      skip_nxt = 1'b0;
    end else if (i_anchor) begin
      skip_nxt = 1'b1;
    end else if (i_load) begin
      request_left_nxt = PAIRS_W'((i_load_live + CHIPS_W'(1)) >> 1);
    end else if (i_advance) begin
      request_left_nxt = PAIRS_W'(i_advance_chips >> 1);
    end else if (request) begin
      request_left_nxt = request_left_r - PAIRS_W'(1);
    end
  end

  // Step the code phase of r[0] by one pair modulo the period
  assign phase_plus = shadow_phase_r + CODE_PHASE_W'(2);
  assign phase_wrapped = {1'b0, shadow_phase_r} + wrap_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_left_r <= '0;
      request_r <= 1'b0;
      pad_left_r <= '0;
      live_left_r <= '0;
      pending_r <= '0;
      drain_r <= 1'b0;
      capture_r <= 1'b0;
      advancing_r <= 1'b0;
      skip_r <= 1'b0;
      wrap_step_r <= '0;
    end else begin
      pending_r <= pending_nxt;
      request_left_r <= request_left_nxt;
      skip_r <= skip_nxt;
      request_r <= (request_left_nxt != '0) || skip_nxt;

      if (i_drop) begin
        pad_left_r <= '0;
        capture_r <= 1'b0;
        drain_r <= (pending_nxt != '0);
      end else begin
        if (drain_r && pending_nxt == '0) drain_r <= 1'b0;

        if (found) begin
          pad_left_r  <= PAIRS_W'((anchor_length_r >> 1) - ((anchor_live_r + CHIPS_W'(1)) >> 1));
          live_left_r <= anchor_live_r;
        end else if (i_anchor) begin
          advancing_r <= 1'b0;
        end else if (i_load) begin
          pad_left_r  <= PAIRS_W'((i_load_length >> 1) - ((i_load_live + CHIPS_W'(1)) >> 1));
          live_left_r <= i_load_live;
          capture_r   <= 1'b1;
          advancing_r <= 1'b0;
        end else if (i_advance) begin
          pad_left_r  <= '0;
          live_left_r <= i_advance_chips;
          advancing_r <= 1'b1;
        end else begin
          if (pad) pad_left_r <= pad_left_r - PAIRS_W'(1);
          if (pad_wide) pad_left_r <= pad_left_r - PAIRS_W'(WIDE_PAIRS);
          if (request) capture_r <= 1'b0;
        end

        if (shift && !i_load && !i_advance && !found) begin
          live_left_r <= (live_left_r > CHIPS_W'(1)) ? live_left_r - CHIPS_W'(2) : '0;
        end
      end

      if (i_load || i_advance) wrap_step_r <= (CODE_PHASE_W + 1)'(2) - {1'b0, i_period};
    end
  end

  // Skipped pairs still in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) discard_r <= '0;
    else discard_r <= discard_r + PENDING_W'(skip_r && !found && !i_drop) - PENDING_W'(discard);
  end

  // Keep the SF of the run from its load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sf_less_two_r <= '0;
    else if (i_load) sf_less_two_r <= i_sf - SF_W'(2);
  end

  // Distance and place in the symbol from the boundary of the last load, and the next anchor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_drop) begin
      distance_r <= '0;
      anchor_min_r <= '0;
      anchor_length_r <= '0;
      anchor_live_r <= '0;
      anchor_valid_r <= 1'b0;
      anchor_chips_r <= '0;
      place_r <= '0;
    end else begin
      if ((request && capture_r) || found) distance_r <= ANCHOR_W'(2);
      else if (request) distance_r <= distance_r + ANCHOR_W'(2);

      // SF is at least 4, so the pair after a boundary starts at place 2
      if ((request && capture_r) || found) place_r <= SF_W'(2);
      else if (request) place_r <= place_next;

      if (i_anchor) begin
        anchor_min_r <= i_anchor_min;
        anchor_length_r <= i_load_length;
        anchor_live_r <= i_load_live;
        anchor_valid_r <= 1'b0;
      end else if (i_load) begin
        anchor_valid_r <= 1'b0;
      end else if (found) begin
        anchor_valid_r <= 1'b1;
        anchor_chips_r <= distance_r;
      end
    end
  end

  // Shadow copy, newest chip in slot 0
  always_ff @(posedge i_clk) begin
    if (pad_wide) begin
      shadow_weight_r <= {shadow_weight_r[ACQ_CHIPS-2*WIDE_PAIRS-1:0], (2 * WIDE_PAIRS)'(0)};
      shadow_mask_r   <= {shadow_mask_r[ACQ_CHIPS-2*WIDE_PAIRS-1:0], (2 * WIDE_PAIRS)'(0)};
    end else if (shift) begin
      shadow_weight_r <= {shadow_weight_r[ACQ_CHIPS-3:0], shift_chips[0], shift_chips[1]};
      shadow_mask_r   <= {shadow_mask_r[ACQ_CHIPS-3:0], shift_live[0], shift_live[1]};
    end
  end

  // Phase of r[0] in the shadow copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_phase_r <= '0;
    end else if (((request && capture_r) || found) && !i_drop) begin
      shadow_phase_r <= i_ref_code.epoch;
    end else if (arrive && advancing_r) begin
      shadow_phase_r <= phase_wrapped[CODE_PHASE_W] ? phase_plus : phase_wrapped[CODE_PHASE_W-1:0];
    end
  end

  // Mask of one symbol slot per segment. Chip slot t holds r[M-1-t], and M is a multiple of 64,
  // so the chip's place in its segment is the complement of t[5:0].
  logic [ACQ_CHIPS-1:0] slot_mask;

  always_comb begin
    for (int t = 0; t < ACQ_CHIPS; t++) begin
      slot_mask[t] = ((~6'(t)) >> i_sf_log) == 6'(i_slot);
    end
  end

  // Active copy
  always_ff @(posedge i_clk) begin
    if (i_swap) begin
      active_weight_r <= shadow_weight_r;
      active_mask_r   <= i_slots ? slot_mask : shadow_mask_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) active_phase_r <= '0;
    else if (i_swap) active_phase_r <= shadow_phase_r;
  end

  // Note where the generator stands after a fetch, to detect a move by another user
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_d_r <= 1'b0;
      fetched_epoch_r <= '0;
    end else begin
      request_d_r <= request;
      if (request_d_r && !request) fetched_epoch_r <= i_ref_code.epoch;
    end
  end

  assign o_fetched_epoch = fetched_epoch_r;
  assign o_weight = active_weight_r;
  assign o_mask = active_mask_r;
  assign o_phase = active_phase_r;
  assign o_anchor_valid = anchor_valid_r;
  assign o_anchor_chips = anchor_chips_r;
  assign o_ready = !request && (pending_r == '0) && (pad_left_r == '0) && !drain_r;

`ifndef SYNTHESIS
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_load || i_advance || i_anchor) |-> o_ready)
  else $error("snf_acq_ref: load or advance while the shadow copy is busy");

  a_swap_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> o_ready)
  else $error("snf_acq_ref: swap before the shadow copy is complete");

  a_request_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   request_r == ((request_left_r != '0) || skip_r))
  else $error("snf_acq_ref: request flag out of step with the pair count");

  a_pending_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r != '1)
  else $error("snf_acq_ref: reference port latency too long");

  a_no_stray_chips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ref.valid |-> (pending_r != '0))
  else $error("snf_acq_ref: reference chips without a request");

  a_live_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_load |-> (i_load_live != '0) && (i_load_live <= i_load_length))
  else $error("snf_acq_ref: load needs 1..length live chips");

  a_anchor_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   skip_r |-> ((ANCHOR_W + 1)'(distance_r) <
                               (ANCHOR_W + 1)'(anchor_min_r) + ((ANCHOR_W + 1)'(sf_less_two_r) << 1) +
                               (ANCHOR_W + 1)'(4)))
  else $error("snf_acq_ref: no symbol boundary found %0d chips after the last", distance_r);

  a_anchor_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_anchor |-> (i_load_live != '0) && (i_load_live <= i_load_length))
  else $error("snf_acq_ref: anchor needs 1..length live chips");

  a_slot_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_swap && i_slots |-> (i_sf_log >= SF_LOG_W'(2)) && (i_sf_log <= SF_LOG_W'(6)) &&
                   ((SLOT_W + 3)'(i_slot) < ((SLOT_W + 3)'(64) >> i_sf_log)))
  else $error("snf_acq_ref: symbol slot %0d outside the segment", i_slot);

  a_period_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_load || i_advance) |-> (i_period >= CODE_PHASE_W'(2)))
  else $error("snf_acq_ref: code period below 2");
`endif

endmodule
