// Finger bookkeeping for the path search

module snf_dwell_fingers
  import snf_pkg::*;
#(
    localparam int PAIRS  = NUM_FINGERS * (NUM_FINGERS - 1) / 2,
    localparam int PAIR_W = $clog2(PAIRS + 1)
) (
    input logic i_clk,

    // Fingers
    /* verilator lint_off UNUSEDSIGNAL */
    input finger_status_t [NUM_FINGERS-1:0] i_finger_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [NUM_FINGERS-1:0] i_assigned,
    input logic           [   FINGER_W-1:0] i_main,

    // Planned first chip of a finger being assigned
    input logic                    i_assign_valid,
    input logic [    FINGER_W-1:0] i_assign_finger,
    input logic [     INDEX_W-1:0] i_assign_index,
    input logic [CODE_PHASE_W-1:0] i_assign_phase,

    // Latest chip of every finger
    output logic [NUM_FINGERS-1:0][     INDEX_W-1:0] o_snap_index,
    output logic [NUM_FINGERS-1:0][      FINE_W-1:0] o_snap_fine,
    output logic [NUM_FINGERS-1:0][CODE_PHASE_W-1:0] o_snap_phase,

    // Next assigned finger from i_compare_from on
    input  logic [FINGER_W-1:0] i_compare_from,
    input  logic                i_compare_done,
    output logic                o_compare_found,
    output logic [FINGER_W-1:0] o_compare_index,

    // Lowest free finger and highest finger other than the main one
    output logic                o_free_found,
    output logic [FINGER_W-1:0] o_free_index,
    output logic                o_evict_found,
    output logic [FINGER_W-1:0] o_evict_index,

    // Pair under test and its weaker finger
    input  logic [  PAIR_W-1:0] i_pair,
    output logic [FINGER_W-1:0] o_pair_low,
    output logic [FINGER_W-1:0] o_pair_high,
    output logic [FINGER_W-1:0] o_weaker,
    output logic [FINGER_W-1:0] o_strongest
);

  logic [FINGER_W-1:0] stronger;
  logic                strongest_found;

  // Record the latest chip, or the planned one at an assignment
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      if (i_assigned[f] && i_finger_status[f].chip_valid) begin
        o_snap_index[f] <= i_finger_status[f].chip_index;
        o_snap_fine[f]  <= i_finger_status[f].fine;
        o_snap_phase[f] <= i_finger_status[f].code_phase;
      end
    end
    if (i_assign_valid) begin
      o_snap_index[i_assign_finger] <= i_assign_index;
      o_snap_fine[i_assign_finger]  <= '0;
      o_snap_phase[i_assign_finger] <= i_assign_phase;
    end
  end

  // Find the next finger to compare, a free finger and one to take back
  always_comb begin
    o_compare_found = 1'b0;
    o_compare_index = '0;
    for (int f = NUM_FINGERS - 1; f >= 0; f--) begin
      if (i_assigned[f] && FINGER_W'(f) >= i_compare_from && !i_compare_done) begin
        o_compare_found = 1'b1;
        o_compare_index = FINGER_W'(f);
      end
    end
    o_free_found  = 1'b0;
    o_free_index  = '0;
    o_evict_found = 1'b0;
    o_evict_index = '0;
    for (int f = 0; f < NUM_FINGERS; f++) begin
      if (!i_assigned[f] && !o_free_found) begin
        o_free_found = 1'b1;
        o_free_index = FINGER_W'(f);
      end
    end
    for (int f = 0; f < NUM_FINGERS; f++) begin
      if (i_assigned[f] && FINGER_W'(f) != i_main) begin
        o_evict_found = 1'b1;
        o_evict_index = FINGER_W'(f);
      end
    end
  end

  // Enumerate the pairs (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  always_comb begin
    o_pair_low  = '0;
    o_pair_high = FINGER_W'(1);
    for (int low = 0, int n = 0; low < NUM_FINGERS; low++) begin
      for (int high = low + 1; high < NUM_FINGERS; high++) begin
        if (i_pair == PAIR_W'(n)) begin
          o_pair_low  = FINGER_W'(low);
          o_pair_high = FINGER_W'(high);
        end
        n++;
      end
    end
  end

  // Take the lower lock count as weaker, the higher index on a tie
  always_comb begin
    if (i_finger_status[o_pair_low].lock_count < i_finger_status[o_pair_high].lock_count) begin
      o_weaker = o_pair_low;
      stronger = o_pair_high;
    end else begin
      o_weaker = o_pair_high;
      stronger = o_pair_low;
    end
  end

  // Find the strongest finger left besides the weaker one, the lower index on a tie
  always_comb begin
    o_strongest = stronger;
    strongest_found = 1'b0;
    for (int f = NUM_FINGERS - 1; f >= 0; f--) begin
      if (i_assigned[f] && FINGER_W'(f) != o_weaker) begin
        if (!strongest_found ||
            i_finger_status[f].lock_count >= i_finger_status[o_strongest].lock_count) begin
          o_strongest = FINGER_W'(f);
          strongest_found = 1'b1;
        end
      end
    end
  end

endmodule
