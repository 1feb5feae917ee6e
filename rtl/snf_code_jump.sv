// Sunfish-DSSS code jump engine

module snf_code_jump
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Start and abort
    input logic                    i_start,
    input logic [CODE_PHASE_W-1:0] i_phase,
    input logic                    i_abort,

    // Configuration, decoded in snf_code
    input logic                    i_stored,
    input logic [             4:0] i_degree,
    input logic [CODE_PHASE_W-1:0] i_period,
    input logic [      LFSR_W-1:0] i_mask,
    input logic [      LFSR_W-1:0] i_top,
    input logic [      LFSR_W-1:0] i_poly_a,
    input logic [      LFSR_W-1:0] i_poly_b,
    input logic [      LFSR_W-1:0] i_fill_a,
    input logic [      LFSR_W-1:0] i_fill_b,
    input logic [ CODE_ADDR_W-1:0] i_last_word,

    // Stored code reads and writes
    input  logic                          i_fill_valid,
    input  logic        [CODE_ADDR_W-1:0] i_fill_addr,
    input  logic        [CODE_WORD_W-1:0] i_fill_data,
    input  code_write_t                   i_write,
    output logic                          o_req,
    output logic        [CODE_ADDR_W-1:0] o_req_addr,

    // Result, loaded into the target generator while o_done
    output logic                    o_busy,
    output logic                    o_done,
    output logic [      LFSR_W-1:0] o_lfsr_a,
    output logic [      LFSR_W-1:0] o_lfsr_b,
    output logic [CODE_PHASE_W-1:0] o_epoch,
    output logic [ CODE_WORD_W-1:0] o_cur_word,
    output logic [ CODE_WORD_W-1:0] o_next_word,
    output logic                    o_next_valid
);

  localparam int HORNER_STEPS = JUMP_HORNER_STEPS;
  localparam int SEQ_BITS = 2 * LFSR_W - 1;
  localparam int COUNT_W = JUMP_COUNT_W;
  localparam int BIT_W = $clog2(CODE_WORD_W);
  localparam int SHIFT_W = $clog2(LFSR_W);
  localparam int PHASE_SHIFT_W = $clog2(CODE_PHASE_W + 1);

  logic                     busy_r;
  logic [      COUNT_W-1:0] count_r;
  logic [      COUNT_W-1:0] work_cfg_r;
  logic [      COUNT_W-1:0] power_cfg_r;
  logic [              1:0] last_part_cfg_r;
  logic [PHASE_SHIFT_W-1:0] exponent_shift_cfg_r;
  logic [      COUNT_W-1:0] unalign_count_r;
  logic [      COUNT_W-1:0] convert_count_r;
  logic [      COUNT_W-1:0] done_count_r;
  logic [      COUNT_W-1:0] power_count_r;
  logic [      COUNT_W-1:0] seq_count_r;
  logic [              1:0] part_r;
  logic [              1:0] last_part_r;
  logic [ CODE_PHASE_W-1:0] phase_r;
  logic [ CODE_PHASE_W-1:0] exponent_r;
  logic [      SHIFT_W-1:0] align_r;
  logic [       LFSR_W-1:0] poly_a_r;
  logic [       LFSR_W-1:0] poly_b_r;
  logic [       LFSR_W-1:0] power_a_r;
  logic [       LFSR_W-1:0] power_b_r;
  logic [       LFSR_W-1:0] acc_a_r;
  logic [       LFSR_W-1:0] acc_b_r;
  logic [       LFSR_W-1:0] seq_state_a_r;
  logic [       LFSR_W-1:0] seq_state_b_r;
  logic [     SEQ_BITS-1:0] seq_a_r;
  logic [     SEQ_BITS-1:0] seq_b_r;
  logic [       LFSR_W-1:0] lfsr_a_r;
  logic [       LFSR_W-1:0] lfsr_b_r;
  logic [  CODE_WORD_W-1:0] cur_word_r;
  logic [  CODE_WORD_W-1:0] next_word_r;
  logic                     cur_valid_r;
  logic                     next_valid_r;

  // Multiply by x modulo the left-aligned polynomial
  function automatic logic [LFSR_W-1:0] times_x(input logic [LFSR_W-1:0] value,
                                                input logic [LFSR_W-1:0] poly);
    return {value[LFSR_W-2:0], 1'b0} ^ (value[LFSR_W-1] ? poly : '0);
  endfunction

  // One part of a Horner square, HORNER_STEPS coefficients of the multiplier
  function automatic logic [LFSR_W-1:0] square_part(
      input logic [LFSR_W-1:0] acc, input logic [LFSR_W-1:0] value, input logic [LFSR_W-1:0] poly,
      input logic [1:0] part, input logic [4:0] degree);
    logic [LFSR_W-1:0] result;
    int position;

    result = acc;
    for (int step = 0; step < HORNER_STEPS; step++) begin
      position = int'(part) * HORNER_STEPS + step;
      if (position < int'(degree)) begin
        result = times_x(result, poly) ^ (value[LFSR_W-1-position] ? value : '0);
      end
    end
    return result;
  endfunction

  // Fibonacci step for the first chips of the sequence
  function automatic logic [LFSR_W-1:0] fibonacci(
      input logic [LFSR_W-1:0] state, input logic [LFSR_W-1:0] poly, input logic [LFSR_W-1:0] top);
    return (state >> 1) | ((^(state & poly)) ? top : '0);
  endfunction

  // Register state from the sum of x^n times the first chips
  function automatic logic [LFSR_W-1:0] to_register(input logic [LFSR_W-1:0] power,
                                                    input logic [SEQ_BITS-1:0] chips,
                                                    input logic [LFSR_W-1:0] mask);
    logic [LFSR_W-1:0] result;
    for (int k = 0; k < LFSR_W; k++) begin
      result[k] = mask[k] & (^(power & chips[k+:LFSR_W]));
    end
    return result;
  endfunction

  // Square-and-multiply datapath
  logic [       1:0] part;
  logic              part_first;
  logic              part_last;
  logic              powering;
  logic [LFSR_W-1:0] square_a;
  logic [LFSR_W-1:0] square_b;
  logic [LFSR_W-1:0] power_a_nxt;
  logic [LFSR_W-1:0] power_b_nxt;
  logic [ SHIFT_W:0] align_nxt;

  assign part = part_r;
  assign part_first = (part_r == 2'd0);
  assign part_last = (part_r == last_part_r);
  assign powering = busy_r && (count_r < power_count_r);

  assign square_a = square_part(part_first ? '0 : acc_a_r, power_a_r, poly_a_r, part, i_degree);
  assign square_b = square_part(part_first ? '0 : acc_b_r, power_b_r, poly_b_r, part, i_degree);

  always_comb begin
    power_a_nxt = power_a_r;
    power_b_nxt = power_b_r;
    if (powering && part_last) begin
      power_a_nxt = exponent_r[CODE_PHASE_W-1] ? times_x(square_a, poly_a_r) : square_a;
      power_b_nxt = exponent_r[CODE_PHASE_W-1] ? times_x(square_b, poly_b_r) : square_b;
    end else if (busy_r && (count_r == unalign_count_r)) begin
      power_a_nxt = power_a_r >> align_r;
      power_b_nxt = power_b_r >> align_r;
    end
  end

  assign align_nxt = (SHIFT_W + 1)'(LFSR_W) - (SHIFT_W + 1)'(i_degree);

  // Jump length of the active configuration
  logic [CODE_PHASE_W-1:0] last_phase;
  logic [             4:0] phase_bits;
  logic [             1:0] last_part;

  always_comb begin
    last_phase = i_period - CODE_PHASE_W'(1);
    phase_bits = 5'd1;
    for (int b = 1; b < CODE_PHASE_W; b++) begin
      if (last_phase[b]) phase_bits = 5'(b + 1);
    end
    last_part = 2'd0;
    if (i_degree > 5'(HORNER_STEPS)) last_part = 2'd1;
    if (i_degree > 5'(2 * HORNER_STEPS)) last_part = 2'd2;
    if (i_degree > 5'(3 * HORNER_STEPS)) last_part = 2'd3;
  end

  // Register the lengths every cycle
  // The configuration changes only in an update cycle, when no jump can start, so the copies are
  // current at every start.
  always_ff @(posedge i_clk) begin
    work_cfg_r <= jump_work(i_stored, i_degree, i_period);
    power_cfg_r <= i_stored ? '0 : COUNT_W'(phase_bits) * COUNT_W'({1'b0, last_part} + 3'd1);
    last_part_cfg_r <= last_part;
    exponent_shift_cfg_r <= PHASE_SHIFT_W'(CODE_PHASE_W) - PHASE_SHIFT_W'(phase_bits);
  end

  // Stored code words of the target phase
  logic [CODE_ADDR_W-1:0] cur_addr;
  logic [CODE_ADDR_W-1:0] next_addr;

  assign cur_addr  = phase_r[BIT_W+:CODE_ADDR_W];
  assign next_addr = (cur_addr == i_last_word) ? '0 : cur_addr + CODE_ADDR_W'(1);

  // Control and datapath registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      count_r <= '0;
    end else if (i_abort) begin
      busy_r  <= 1'b0;
      count_r <= '0;
    end else if (i_start) begin
      busy_r  <= 1'b1;
      count_r <= '0;
    end else if (busy_r) begin
      busy_r  <= (count_r != done_count_r);
      count_r <= count_r + COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      phase_r         <= i_phase;
      exponent_r      <= i_phase << exponent_shift_cfg_r;
      unalign_count_r <= work_cfg_r;
      convert_count_r <= work_cfg_r + COUNT_W'(1);
      done_count_r    <= work_cfg_r + COUNT_W'(2);
      power_count_r   <= power_cfg_r;
      seq_count_r     <= COUNT_W'({i_degree, 1'b0}) - COUNT_W'(1);
      part_r          <= 2'd0;
      last_part_r     <= last_part_cfg_r;
      align_r         <= align_nxt[SHIFT_W-1:0];
      poly_a_r        <= i_poly_a << align_nxt;
      poly_b_r        <= i_poly_b << align_nxt;
      power_a_r       <= LFSR_W'(1) << align_nxt;
      power_b_r       <= LFSR_W'(1) << align_nxt;
      seq_state_a_r   <= i_fill_a;
      seq_state_b_r   <= i_fill_b;
    end else begin
      power_a_r <= power_a_nxt;
      power_b_r <= power_b_nxt;
      if (powering) begin
        acc_a_r <= square_a;
        acc_b_r <= square_b;
      end
      if (powering) part_r <= part_last ? 2'd0 : part_r + 2'd1;
      if (powering && part_last) exponent_r <= exponent_r << 1;

      // Collect the first 2d - 1 chips of each sequence, chip i into bit i
      if (busy_r && (count_r < seq_count_r)) begin
        seq_state_a_r         <= fibonacci(seq_state_a_r, i_poly_a, i_top);
        seq_state_b_r         <= fibonacci(seq_state_b_r, i_poly_b, i_top);
        seq_a_r[count_r[5:0]] <= seq_state_a_r[0];
        seq_b_r[count_r[5:0]] <= seq_state_b_r[0];
      end

      if (busy_r && (count_r == convert_count_r)) begin
        lfsr_a_r <= to_register(power_a_r, seq_a_r, i_mask);
        lfsr_b_r <= to_register(power_b_r, seq_b_r, i_mask);
      end
    end
  end

  // Word buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r  <= 1'b0;
      next_valid_r <= 1'b0;
    end else if (i_start) begin
      cur_valid_r  <= 1'b0;
      next_valid_r <= 1'b0;
    end else begin
      if (i_fill_valid && !cur_valid_r && (i_fill_addr == cur_addr)) cur_valid_r <= 1'b1;
      if (i_fill_valid && !next_valid_r && (i_fill_addr == next_addr)) next_valid_r <= 1'b1;
      if (i_write.valid && &i_write.strb && (i_write.addr == cur_addr)) cur_valid_r <= 1'b1;
      if (i_write.valid && &i_write.strb && (i_write.addr == next_addr)) next_valid_r <= 1'b1;
    end
  end

  // Merge writes into the buffered word or the read data of this cycle. A write of fewer than
  // eight bytes leaves an empty buffer empty, so the buffer reads the merged word from the RAM.
  logic [CODE_WORD_W-1:0] cur_word_in;
  logic [CODE_WORD_W-1:0] next_word_in;

  assign cur_word_in = (i_fill_valid && !cur_valid_r && (i_fill_addr == cur_addr)) ? i_fill_data :
      cur_word_r;
  assign next_word_in = (i_fill_valid && !next_valid_r && (i_fill_addr == next_addr)) ?
      i_fill_data : next_word_r;

  always_ff @(posedge i_clk) begin
    cur_word_r  <= cur_word_in;
    next_word_r <= next_word_in;
    if (i_write.valid && (i_write.addr == cur_addr)) begin
      cur_word_r <= code_merge(cur_word_in, i_write.data, i_write.strb);
    end
    if (i_write.valid && (i_write.addr == next_addr)) begin
      next_word_r <= code_merge(next_word_in, i_write.data, i_write.strb);
    end
  end

  assign o_req = busy_r && i_stored && !(cur_valid_r && next_valid_r);
  assign o_req_addr = cur_valid_r ? next_addr : cur_addr;

  // Outputs
  assign o_busy = busy_r;
  assign o_done = busy_r && (count_r == done_count_r);
  assign o_lfsr_a = lfsr_a_r;
  assign o_lfsr_b = lfsr_b_r;
  assign o_epoch = phase_r;
  assign o_cur_word = cur_word_r;
  assign o_next_word = next_word_r;
  assign o_next_valid = next_valid_r;

`ifndef SYNTHESIS
  int unsigned elapsed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || !busy_r) elapsed <= 0;
    else elapsed <= elapsed + 1;
  end

  // Jump within its bound
  a_jump_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> (elapsed < JUMP_BOUND))
  else $error("snf_code_jump: jump still busy after %0d cycles", elapsed);

  // No start while busy
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("snf_code_jump: start while busy");

  // Stored words fetched in time
  a_words_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_done && i_stored) |-> (cur_valid_r && next_valid_r))
  else $error("snf_code_jump: stored code words not fetched by the end of the jump");
`endif

endmodule
