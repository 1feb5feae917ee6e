// Finger timing discriminator

module snf_finger_disc
  import snf_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic                     i_valid,
    input  logic                     i_dot,
    input  logic signed [DUMP_W-1:0] i_early_re,
    input  logic signed [DUMP_W-1:0] i_early_im,
    input  logic signed [DUMP_W-1:0] i_prompt_re,
    input  logic signed [DUMP_W-1:0] i_prompt_im,
    input  logic signed [DUMP_W-1:0] i_late_re,
    input  logic signed [DUMP_W-1:0] i_late_im,
    output logic                     o_valid,
    output logic signed [DISC_W-1:0] o_disc
);

  localparam int VALUES = 6;
  localparam int EARLY_RE = 0;
  localparam int EARLY_IM = 1;
  localparam int PROMPT_RE = 2;
  localparam int PROMPT_IM = 3;
  localparam int LATE_RE = 4;
  localparam int LATE_IM = 5;
  localparam int STAGES = 10;
  localparam int NORM_W = 15;
  localparam int DIFF_W = NORM_W + 1;
  localparam int SQUARE_W = 2 * NORM_W;
  localparam int POWER_W2 = SQUARE_W + 1;
  localparam int NUM_W = 32;
  localparam int DEN_W = 31;
  localparam int POS_W = 5;
  localparam int SHIFT_W = 4;
  localparam int INDEX_W2 = 8;
  localparam int RECIP_W = 16;
  localparam int NUMN_W = 16;
  localparam int PROD_W = NUMN_W + RECIP_W;
  localparam int SCALE = 13;
  localparam int DISC_SHIFT = 12;

  // Reciprocal of the mantissa 1 + (i + 1/2)/256 in units of 2^-15, rounded
  typedef logic [RECIP_W-1:0] recip_table_t[2**INDEX_W2];

  function automatic recip_table_t recip_table();
    recip_table_t table_out;
    for (int i = 0; i < 2 ** INDEX_W2; i++) begin
      longint divisor = 2 * longint'(i) + 513;
      table_out[i] = RECIP_W'(((longint'(1) << 25) + divisor) / (2 * divisor));
    end
    return table_out;
  endfunction

  localparam recip_table_t RECIP = recip_table();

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

  // Find the highest sign change over all six values
  logic signed [DUMP_W-1:0] in_value  [VALUES];
  logic        [DUMP_W-2:0] changes;
  logic signed [DUMP_W-1:0] value_r   [VALUES];
  logic        [DUMP_W-2:0] changes_r;
  logic                     dot_r     [STAGES];

  assign in_value[EARLY_RE]  = i_early_re;
  assign in_value[EARLY_IM]  = i_early_im;
  assign in_value[PROMPT_RE] = i_prompt_re;
  assign in_value[PROMPT_IM] = i_prompt_im;
  assign in_value[LATE_RE]   = i_late_re;
  assign in_value[LATE_IM]   = i_late_im;

  always_comb begin
    changes = '0;
    for (int v = 0; v < VALUES; v++) begin
      changes = changes | (in_value[v][DUMP_W-2:0] ^ in_value[v][DUMP_W-1:1]);
    end
  end

  always_ff @(posedge i_clk) begin
    changes_r <= changes;
    value_r   <= in_value;
    dot_r[0]  <= i_dot;
    for (int s = 1; s < STAGES; s++) begin
      dot_r[s] <= dot_r[s-1];
    end
  end

  // Choose the block shift
  logic        [SHIFT_W-1:0] block_shift;
  logic        [SHIFT_W-1:0] block_shift_r;
  logic signed [ DUMP_W-1:0] value2_r      [VALUES];

  always_comb begin
    block_shift = '0;
    for (int b = NORM_W - 1; b < DUMP_W - 1; b++) begin
      if (changes_r[b]) block_shift = SHIFT_W'(b - NORM_W + 2);
    end
  end

  always_ff @(posedge i_clk) begin
    block_shift_r <= block_shift;
    value2_r      <= value_r;
  end

  // Scale every value to 15 bits
  logic signed [NORM_W-1:0] norm_r[VALUES];

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < VALUES; v++) begin
      norm_r[v] <= NORM_W'(value2_r[v] >>> block_shift_r);
    end
  end

  // Square and difference
  logic        [SQUARE_W-1:0] square_r    [VALUES];
  logic signed [  DIFF_W-1:0] diff_re_r;
  logic signed [  DIFF_W-1:0] diff_im_r;
  logic signed [  NORM_W-1:0] prompt_re_r;
  logic signed [  NORM_W-1:0] prompt_im_r;

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < VALUES; v++) begin
      square_r[v] <= SQUARE_W'(norm_r[v] * norm_r[v]);
    end
    diff_re_r   <= DIFF_W'(norm_r[EARLY_RE]) - DIFF_W'(norm_r[LATE_RE]);
    diff_im_r   <= DIFF_W'(norm_r[EARLY_IM]) - DIFF_W'(norm_r[LATE_IM]);
    prompt_re_r <= norm_r[PROMPT_RE];
    prompt_im_r <= norm_r[PROMPT_IM];
  end

  // Sum powers and form the dot-product terms
  logic        [POWER_W2-1:0] power_early_r;
  logic        [POWER_W2-1:0] power_prompt_r;
  logic        [POWER_W2-1:0] power_late_r;
  logic signed [   NUM_W-1:0] dot_re_r;
  logic signed [   NUM_W-1:0] dot_im_r;

  always_ff @(posedge i_clk) begin
    power_early_r  <= POWER_W2'(square_r[EARLY_RE]) + POWER_W2'(square_r[EARLY_IM]);
    power_prompt_r <= POWER_W2'(square_r[PROMPT_RE]) + POWER_W2'(square_r[PROMPT_IM]);
    power_late_r   <= POWER_W2'(square_r[LATE_RE]) + POWER_W2'(square_r[LATE_IM]);
    dot_re_r       <= NUM_W'(diff_re_r) * NUM_W'(prompt_re_r);
    dot_im_r       <= NUM_W'(diff_im_r) * NUM_W'(prompt_im_r);
  end

  // Form numerator and denominator
  logic signed [NUM_W-1:0] num_r;
  logic        [DEN_W-1:0] den_r;

  always_ff @(posedge i_clk) begin
    if (dot_r[4]) begin
      num_r <= dot_re_r + dot_im_r;
      den_r <= DEN_W'(power_prompt_r);
    end else begin
      num_r <= NUM_W'(power_early_r) - NUM_W'(power_late_r);
      den_r <= DEN_W'(power_early_r) + DEN_W'(power_late_r);
    end
  end

  // Find the leading one of the denominator
  logic        [POS_W-1:0] lead;
  logic        [POS_W-1:0] lead_r;
  logic                    zero_r [3];
  logic signed [NUM_W-1:0] num2_r;
  logic        [DEN_W-1:0] den2_r;

  always_comb begin
    lead = '0;
    for (int b = 0; b < DEN_W; b++) begin
      if (den_r[b]) lead = POS_W'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    lead_r    <= lead;
    zero_r[0] <= (den_r == '0);
    zero_r[1] <= zero_r[0];
    zero_r[2] <= zero_r[1];
    num2_r    <= num_r;
    den2_r    <= den_r;
  end

  // Look up the reciprocal and scale the numerator
  localparam int WIDE_W = NUM_W + SCALE;

  // Only the eight bits under the leading one index the table
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    DEN_W:0] den_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ WIDE_W-1:0] num_scaled;
  logic        [RECIP_W-1:0] recip_r;
  logic signed [ NUMN_W-1:0] numn_r;

  assign den_norm   = {1'b0, den2_r} << (POS_W'(DEN_W) - lead_r);
  assign num_scaled = (WIDE_W'(num2_r) <<< SCALE) >>> lead_r;

  always_ff @(posedge i_clk) begin
    recip_r <= RECIP[den_norm[DEN_W-1-:INDEX_W2]];
    if (num_scaled > WIDE_W'((1 << (NUMN_W - 1)) - 1)) begin
      numn_r <= NUMN_W'((1 << (NUMN_W - 1)) - 1);
    end else if (num_scaled < -WIDE_W'(1 << (NUMN_W - 1))) begin
      numn_r <= NUMN_W'(-(1 << (NUMN_W - 1)));
    end else begin
      numn_r <= NUMN_W'(num_scaled);
    end
  end

  // Multiply by the reciprocal
  logic signed [PROD_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    product_r <= PROD_W'(numn_r) * PROD_W'(signed'({1'b0, recip_r}));
  end

  // Limit the result to one for the power ratio and two for the dot product
  localparam logic signed [DISC_W-1:0] EMLP_LIMIT = DISC_W'(1 << 16);
  localparam logic signed [DISC_W-1:0] DOT_LIMIT = DISC_W'(1 << 17);

  logic signed [DISC_W-1:0] disc_wide;
  logic signed [DISC_W-1:0] disc_limit;
  logic signed [DISC_W-1:0] disc_r;

  assign disc_wide  = DISC_W'(product_r >>> DISC_SHIFT);
  assign disc_limit = dot_r[STAGES-2] ? DOT_LIMIT : EMLP_LIMIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disc_r <= '0;
    end else if (valid_r[STAGES-2]) begin
      if (zero_r[2]) begin
        disc_r <= '0;
      end else if (disc_wide > disc_limit) begin
        disc_r <= disc_limit;
      end else if (disc_wide < -disc_limit) begin
        disc_r <= -disc_limit;
      end else begin
        disc_r <= disc_wide;
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_disc  = disc_r;

`ifndef SYNTHESIS
  default disable iff (!i_rst_n);

  // Normalized power ratio stays within one
  a_emlp_range :
  assert property (@(posedge i_clk) (o_valid && !dot_r[STAGES-1]) |->
      (o_disc <= DISC_W'(1 << 16)) && (o_disc >= -DISC_W'(1 << 16)));

  a_known_valid :
  assert property (@(posedge i_clk) !$isunknown(o_valid));

  a_known_disc :
  assert property (@(posedge i_clk) o_valid |-> !$isunknown(o_disc));
`endif

endmodule
