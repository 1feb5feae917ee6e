// Finger loop weight of a dump

module snf_finger_weight
  import snf_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic                     i_valid,
    input  logic                     i_locked,
    input  logic signed [DUMP_W-1:0] i_prompt_re,
    input  logic signed [DUMP_W-1:0] i_prompt_im,
    output logic                     o_valid,
    output logic        [       3:0] o_shift
);

  localparam int STAGES = 10;
  localparam int MAG_W = DUMP_W;
  localparam int DIFF_W = MAG_W + 1;
  localparam int LEVELS = 4;
  localparam int COUNT_W = 3;
  localparam int FULL_SHIFT = 4;
  localparam int WEAK_SHIFT = 6;
  localparam int UPDATE = 3;

  logic valid_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else if (i_clear) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      for (int s = 1; s < STAGES; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  // Take magnitudes of both parts
  logic [MAG_W-1:0] abs_re_r;
  logic [MAG_W-1:0] abs_im_r;
  logic             locked_r [UPDATE+1];

  always_ff @(posedge i_clk) begin
    abs_re_r    <= i_prompt_re[DUMP_W-1] ? MAG_W'(-i_prompt_re) : MAG_W'(i_prompt_re);
    abs_im_r    <= i_prompt_im[DUMP_W-1] ? MAG_W'(-i_prompt_im) : MAG_W'(i_prompt_im);
    locked_r[0] <= i_locked;
    for (int s = 1; s <= UPDATE; s++) begin
      locked_r[s] <= locked_r[s-1];
    end
  end

  // Order the parts
  logic [MAG_W-1:0] larger_r;
  logic [MAG_W-1:0] smaller_r;

  always_ff @(posedge i_clk) begin
    larger_r  <= (abs_re_r > abs_im_r) ? abs_re_r : abs_im_r;
    smaller_r <= (abs_re_r > abs_im_r) ? abs_im_r : abs_re_r;
  end

  // Approximate the prompt magnitude
  logic [MAG_W-1:0] mag_r;

  always_ff @(posedge i_clk) begin
    mag_r <= larger_r + (smaller_r >> 1);
  end

  // Count the levels of the threshold the magnitude falls below
  logic        [ MAG_W-1:0] level_r;
  logic        [ MAG_W-1:0] thresh_r;
  logic                     have_level_r;
  logic        [LEVELS-1:0] below_r;
  logic signed [DIFF_W-1:0] diff_r;
  logic        [ MAG_W-1:0] mag2_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LEVELS; j++) begin
      below_r[j] <= have_level_r && (mag_r < (thresh_r >> j));
    end
    diff_r <= DIFF_W'(mag_r) - DIFF_W'(level_r);
    mag2_r <= mag_r;
  end

  logic [COUNT_W-1:0] count;

  always_comb begin
    count = '0;
    for (int j = 0; j < LEVELS; j++) begin
      count = count + COUNT_W'(below_r[j]);
    end
  end

  // Follow the magnitude of dumps before symbol lock. Weak dumps move the
  // level four times slower, so a run of cancelled dumps cannot pull it down
  // to their own size within a unique word.
  logic [COUNT_W-1:0] count_r;
  logic [        2:0] level_shift;

  assign level_shift = (count == '0) ? 3'(FULL_SHIFT) : 3'(WEAK_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      have_level_r <= 1'b0;
      level_r      <= '0;
    end else if (valid_r[UPDATE] && !locked_r[UPDATE]) begin
      have_level_r <= 1'b1;
      if (!have_level_r) begin
        level_r <= mag2_r;
      end else begin
        level_r <= MAG_W'(signed'(DIFF_W'(level_r)) + (diff_r >>> level_shift));
      end
    end
    count_r <= locked_r[UPDATE] ? '0 : count;
  end

  // Set the threshold at three quarters of the level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      thresh_r <= '0;
    end else begin
      thresh_r <= level_r - (level_r >> 2);
    end
  end

  // Delay the shift to the discriminator output
  localparam int DELAY = STAGES - UPDATE - 2;

  logic [COUNT_W-1:0] count_delay_r[DELAY];

  always_ff @(posedge i_clk) begin
    count_delay_r[0] <= count_r;
    for (int s = 1; s < DELAY; s++) begin
      count_delay_r[s] <= count_delay_r[s-1];
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_shift = {count_delay_r[DELAY-1], 1'b0};

`ifndef SYNTHESIS
  default disable iff (!i_rst_n);

  // Level updates are at least four cycles apart, as dumps before symbol lock
  // hold at least 4 chips
  a_update_spacing :
  assert property (@(posedge i_clk) (valid_r[UPDATE] && !locked_r[UPDATE]) |->
      !(valid_r[UPDATE-1] && !locked_r[UPDATE-1]) && !(valid_r[UPDATE-2] && !locked_r[UPDATE-2]) &&
      !(valid_r[UPDATE-3] && !locked_r[UPDATE-3]));

  a_known_valid :
  assert property (@(posedge i_clk) !$isunknown(o_valid));

  a_known_shift :
  assert property (@(posedge i_clk) o_valid |-> !$isunknown(o_shift));
`endif

endmodule
