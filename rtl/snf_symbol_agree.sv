// Sunfish-DSSS product agreement check

module snf_symbol_agree
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_clear,
    input logic                   i_enable,
    input logic [NUM_FINGERS-1:0] i_active,
    input logic [   FINGER_W-1:0] i_main_finger,

    // Stored products of the symbol being combined
    input logic                                 i_valid,
    input logic [NUM_FINGERS-1:0]               i_written,
    input logic [NUM_FINGERS-1:0][CORDIC_W-1:0] i_re,
    input logic [NUM_FINGERS-1:0][CORDIC_W-1:0] i_im,

    output logic [NUM_FINGERS-1:0] o_drop
);

  localparam int SCORE_W = 6;
  localparam logic [SCORE_W-1:0] SCORE_UP = 1;
  localparam logic [SCORE_W-1:0] SCORE_DOWN = 2;
  localparam logic [SCORE_W-1:0] SCORE_PASS = 32;
  localparam logic [SCORE_W-1:0] SCORE_MAX = 48;
  localparam int PRODUCT_W = 2 * CORDIC_W;

  typedef logic signed [CORDIC_W-1:0] rail_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PRODUCT_W:0] correlation_t;

  // Restart every score when the reference moves
  logic [FINGER_W-1:0] main_r;
  logic main_moved;
  logic [NUM_FINGERS-1:0] reset;

  always_ff @(posedge i_clk) main_r <= i_main_finger;

  assign main_moved = main_r != i_main_finger;
  assign reset = {NUM_FINGERS{!i_rst_n || i_clear || main_moved}} | ~i_active;

  // Step 1: take the reference's product and the fingers to compare
  rail_t ref_re_r;
  rail_t ref_im_r;
  rail_t [NUM_FINGERS-1:0] re_r;
  rail_t [NUM_FINGERS-1:0] im_r;
  logic [NUM_FINGERS-1:0] compare_r;

  always_ff @(posedge i_clk) begin
    ref_re_r <= i_re[i_main_finger];
    ref_im_r <= i_im[i_main_finger];
    re_r <= i_re;
    im_r <= i_im;
    for (int f = 0; f < NUM_FINGERS; f++) begin
      compare_r[f] <= !reset[f] && i_enable && i_valid && i_written[f] &&
          i_written[i_main_finger] && FINGER_W'(f) != i_main_finger;
    end
  end

  // Step 2: rail products, and skip a reference product within 45 degrees of no turn.
  // The preamble sends no turn, so a finger a code period off agrees there with the
  // reference on every symbol and must not be scored.
  logic signed [CORDIC_W:0] ref_im_size;
  logic turned;
  product_t re_product_r[NUM_FINGERS];
  product_t im_product_r[NUM_FINGERS];
  logic [NUM_FINGERS-1:0] score_r1;

  assign ref_im_size = ref_im_r < 0 ? -(CORDIC_W + 1)'(ref_im_r) : (CORDIC_W + 1)'(ref_im_r);
  assign turned = (CORDIC_W + 1)'(ref_re_r) <= ref_im_size;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      re_product_r[f] <= $signed(re_r[f]) * ref_re_r;
      im_product_r[f] <= $signed(im_r[f]) * ref_im_r;
      score_r1[f] <= compare_r[f] && turned && !reset[f];
    end
  end

  // Step 3: real part of the finger's product times the conjugate of the reference's
  correlation_t correlation_r[NUM_FINGERS];
  logic [NUM_FINGERS-1:0] score_r2;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      correlation_r[f] <= correlation_t'(re_product_r[f]) + correlation_t'(im_product_r[f]);
      score_r2[f] <= score_r1[f] && !reset[f];
    end
  end

  // Step 4: count agreement up and disagreement down, within 0 and SCORE_MAX
  logic [NUM_FINGERS-1:0][SCORE_W-1:0] score_r;
  logic [NUM_FINGERS-1:0] kept_r;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      if (reset[f]) begin
        score_r[f] <= '0;
      end else if (score_r2[f]) begin
        if (correlation_r[f] > 0) begin
          score_r[f] <= score_r[f] >= SCORE_MAX - SCORE_UP ? SCORE_MAX : score_r[f] + SCORE_UP;
        end else begin
          score_r[f] <= score_r[f] <= SCORE_DOWN ? '0 : score_r[f] - SCORE_DOWN;
        end
      end
    end
  end

  // Step 5: take a finger in at SCORE_PASS and leave it in until the score is 0
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      if (reset[f]) kept_r[f] <= 1'b0;
      else if (score_r[f] >= SCORE_PASS) kept_r[f] <= 1'b1;
      else if (score_r[f] == '0) kept_r[f] <= 1'b0;
    end
  end

  // Never drop the reference itself, also in the cycle the main role moves
  always_comb begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      o_drop[f] = i_enable && !kept_r[f] && FINGER_W'(f) != i_main_finger;
    end
  end

`ifndef SYNTHESIS
  a_drop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_drop))
  else $error("snf_symbol_agree: unknown drop");

  for (genvar f = 0; f < NUM_FINGERS; f++) begin : g_check
    a_score_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) score_r[f] <= SCORE_MAX)
    else $error("snf_symbol_agree: score of finger %0d above %0d", f, SCORE_MAX);
  end
`endif

endmodule
