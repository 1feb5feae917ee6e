// Search fence after a burst end

module snf_dwell_fence
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [INDEX_W-1:0] i_index,
    input logic [4:0] i_segments,

    // Channel events
    input logic i_clear,
    input logic i_end,
    input logic i_settled,

    // First search run, taken in the cycle of i_taken
    input logic               i_taken,
    input logic               i_timed,
    input logic [INDEX_W-1:0] i_start_index,

    // Fence still being added, and the start index once it is
    output logic               o_busy,
    output logic               o_ready,
    output logic [INDEX_W-1:0] o_start_index
);

  localparam int SEGMENT_W = 5;
  localparam int SEGMENT_SAMPLES_W = 7;
  localparam int FENCE_MIN_SAMPLES = 640;
  localparam logic [SEGMENT_W-1:0] FENCE_SEGMENTS_MIN = SEGMENT_W'(FENCE_MIN_SAMPLES >> SEGMENT_SAMPLES_W);

  typedef enum logic [1:0] {
    FENCE_OFF,
    FENCE_HELD,
    FENCE_LOW,
    FENCE_READY
  } fence_e;

  fence_e                 fence_r;
  logic   [  INDEX_W-1:0] end_r;
  logic   [SEGMENT_W-1:0] segments;

  // Fence off max(2M, 640) samples after a burst end
  assign segments = (i_segments < FENCE_SEGMENTS_MIN) ? FENCE_SEGMENTS_MIN : i_segments;

  // Add the fence in two halves once the configuration has settled
  snf_dwell_add u_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_low  ((fence_r == FENCE_HELD) && i_settled),
      .i_high (fence_r == FENCE_LOW),
      .i_a    (end_r),
      .i_b    (INDEX_W'({segments, SEGMENT_SAMPLES_W'(0)})),
      .o_sum  (o_start_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_r <= FENCE_OFF;
      end_r   <= '0;
    end else if (i_clear) begin
      fence_r <= FENCE_OFF;
    end else if (i_end) begin
      fence_r <= FENCE_HELD;
      end_r   <= i_index;
    end else begin
      case (fence_r)
        FENCE_HELD: begin
          if (i_settled) fence_r <= FENCE_LOW;
        end
        FENCE_LOW: begin
          fence_r <= FENCE_READY;
        end
        FENCE_READY: begin
          if (i_taken) fence_r <= FENCE_OFF;
        end
        default: fence_r <= FENCE_OFF;
      endcase
    end
  end

  assign o_busy  = (fence_r == FENCE_HELD) || (fence_r == FENCE_LOW);
  assign o_ready = fence_r == FENCE_READY;

`ifndef SYNTHESIS
  a_search_outside_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_taken && fence_r != FENCE_OFF |->
      i_timed && (INDEX_W'(i_start_index - end_r) >= INDEX_W'({segments, SEGMENT_SAMPLES_W'(0)})) &&
      (INDEX_W'(i_start_index - end_r) >= INDEX_W'(FENCE_MIN_SAMPLES)))
  else
    $error("snf_dwell_fence: search starts at %0d inside the fence from %0d", i_start_index, end_r);
`endif

endmodule
