// Sunfish-DSSS code generator

module snf_code_gen
  import snf_pkg::*;
#(
    parameter int SLEW_W = CODE_PHASE_W + 2,
    parameter int SUM_W  = SF_W + 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration, decoded in snf_code
    input logic                                                i_stored,
    input logic [      LFSR_W-1:0]                             i_poly_a,
    input logic [      LFSR_W-1:0]                             i_poly_b,
    input logic [      LFSR_W-1:0]                             i_top,
    input logic [      LFSR_W-1:0]                             i_fill_a,
    input logic [      LFSR_W-1:0]                             i_fill_b,
    input logic [      LFSR_W-1:0]                             i_fill_a_step,
    input logic [      LFSR_W-1:0]                             i_fill_b_step,
    input logic [CODE_PHASE_W-1:0]                             i_period,
    input logic [CODE_PHASE_W-1:0]                             i_period_last,
    input logic [CODE_PHASE_W-1:0]                             i_period_second,
    input logic                                                i_period_one,
    input logic [ CODE_ADDR_W-1:0]                             i_last_word,
    input logic [        SF_W-1:0]                             i_sf,
    input logic [        SF_W-1:0]                             i_sym_mid,
    input logic [             3:0][            2:0][SUM_W-1:0] i_wrap_offset,
    input logic [             3:0][SYM_INDEX_W-1:0]            i_index_step,
    input logic                                                i_cfg_ok,

    // Head words of the stored code
    input logic [CODE_WORD_W-1:0] i_head0,
    input logic [CODE_WORD_W-1:0] i_head1,

    // Steps and commands
    input logic                           i_strobe,
    input logic                           i_double,
    input logic                           i_hold,
    input logic                           i_reload,
    input logic                           i_slew_valid,
    input logic signed [  CODE_PHASE_W:0] i_slew,
    input logic                           i_load,
    input logic        [      LFSR_W-1:0] i_load_lfsr_a,
    input logic        [      LFSR_W-1:0] i_load_lfsr_b,
    input logic        [CODE_PHASE_W-1:0] i_load_epoch,
    input logic        [        SF_W-1:0] i_load_chip_in_sym,
    input logic        [ SYM_INDEX_W-1:0] i_load_sym_index,
    input logic        [ CODE_WORD_W-1:0] i_load_cur_word,
    input logic        [ CODE_WORD_W-1:0] i_load_next_word,
    input logic                           i_load_next_valid,
    input logic signed [      SLEW_W-1:0] i_load_slew,
    input logic                           i_load_slew_zero,
    input logic                           i_load_slew_one,
    input logic                           i_load_write_cur,
    input logic                           i_load_write_next,
    input logic                           i_load_fill_next,

    // Stored code reads and writes
    input  logic                          i_fill_valid,
    input  logic        [CODE_ADDR_W-1:0] i_fill_addr,
    input  logic        [CODE_WORD_W-1:0] i_fill_data,
    input  code_write_t                   i_write,
    output logic                          o_req,
    output logic        [CODE_ADDR_W-1:0] o_req_addr,

    // Outputs
    output code_chip_t o_chip,
    output logic [1:0] o_pair,

    // State after this cycle's own step, for a copy
    output logic        [      LFSR_W-1:0] o_step_lfsr_a,
    output logic        [      LFSR_W-1:0] o_step_lfsr_b,
    output logic        [CODE_PHASE_W-1:0] o_step_epoch,
    output logic        [        SF_W-1:0] o_step_chip_in_sym,
    output logic        [ SYM_INDEX_W-1:0] o_step_sym_index,
    output logic        [ CODE_WORD_W-1:0] o_step_cur_word,
    output logic        [ CODE_WORD_W-1:0] o_step_next_word,
    output logic                           o_step_next_valid,
    output logic signed [      SLEW_W-1:0] o_step_slew,
    output logic                           o_step_slew_zero,
    output logic                           o_step_slew_one,
    output logic                           o_step_write_cur,
    output logic                           o_step_write_next,
    output logic                           o_step_fill_next
);

  localparam int BIT_W = $clog2(CODE_WORD_W);
  localparam int WRAPS = 4;
  localparam int STEP_COUNTS = 3;

  // State
  logic        [      LFSR_W-1:0] lfsr_a_r;
  logic        [      LFSR_W-1:0] lfsr_b_r;
  logic        [CODE_PHASE_W-1:0] epoch_r;
  logic        [        SF_W-1:0] chip_in_sym_r;
  logic        [ SYM_INDEX_W-1:0] sym_index_r;
  logic        [ CODE_WORD_W-1:0] cur_word_r;
  logic        [ CODE_WORD_W-1:0] next_word_r;
  logic                           next_valid_r;
  logic signed [      SLEW_W-1:0] slew_r;
  logic                           slew_zero_r;
  logic                           slew_one_r;

  logic        [      LFSR_W-1:0] lfsr_a_nxt;
  logic        [      LFSR_W-1:0] lfsr_b_nxt;
  logic        [CODE_PHASE_W-1:0] epoch_nxt;
  logic        [        SF_W-1:0] chip_in_sym_nxt;
  logic        [ SYM_INDEX_W-1:0] sym_index_nxt;
  logic        [ CODE_WORD_W-1:0] cur_word_nxt;
  logic        [ CODE_WORD_W-1:0] next_word_nxt;
  logic                           next_valid_nxt;
  logic signed [      SLEW_W-1:0] slew_nxt;
  logic                           slew_zero_nxt;
  logic                           slew_one_nxt;

  // Steps of this cycle
  logic        [             1:0] steps;
  logic signed [      SLEW_W-1:0] slew_used;
  logic                           slew_positive;
  logic                           slew_negative;
  logic                           slew_last;

  assign slew_negative = slew_r[SLEW_W-1];
  assign slew_positive = !slew_negative && !slew_zero_r;
  assign slew_last = slew_one_r;

  always_comb begin
    steps = {1'b0, i_strobe};
    slew_used = '0;
    if (i_double) begin
      steps = 2'd2;
    end else if (!i_slew_valid && slew_positive) begin
      steps = (i_strobe || !slew_last) ? 2'd2 : 2'd1;
      slew_used = i_strobe ? SLEW_W'(1) : SLEW_W'(steps);
    end else if (!i_slew_valid && slew_negative) begin
      steps = 2'd0;
      slew_used = i_strobe ? -SLEW_W'(1) : '0;
    end
  end

  // Code phase
  logic                    at_last;
  logic                    at_second;
  logic [CODE_PHASE_W-1:0] epoch_step;

  assign at_last   = (epoch_r == i_period_last);
  assign at_second = (epoch_r == i_period_second);

  always_comb begin
    case (steps)
      2'd1: epoch_step = at_last ? '0 : epoch_r + CODE_PHASE_W'(1);
      2'd2: begin
        if (at_second || (at_last && i_period_one)) epoch_step = '0;
        else if (at_last) epoch_step = CODE_PHASE_W'(1);
        else epoch_step = epoch_r + CODE_PHASE_W'(2);
      end
      default: epoch_step = epoch_r;
    endcase
  end

  // LFSR pair, one and two steps ahead
  function automatic logic [LFSR_W-1:0] lfsr_advance(
      input logic [LFSR_W-1:0] state, input logic [LFSR_W-1:0] poly, input logic [LFSR_W-1:0] top,
      input logic [LFSR_W-1:0] fill, input logic [LFSR_W-1:0] fill_step, input logic [1:0] count,
      input logic last, input logic second, input logic one);
    logic feedback1;
    logic feedback2;
    logic [LFSR_W-1:0] shifted;
    logic [LFSR_W-1:0] result;

    shifted   = state >> 1;
    feedback1 = ^(state & poly);
    feedback2 = (^(shifted & poly)) ^ (feedback1 & |(poly & top));
    case (count)
      2'd1: result = last ? fill : (shifted | (feedback1 ? top : '0));
      2'd2: begin
        if (second || (last && one)) result = fill;
        else if (last) result = fill_step;
        else result = (state >> 2) | (feedback1 ? (top >> 1) : '0) | (feedback2 ? top : '0);
      end
      default: result = state;
    endcase
    return result;
  endfunction

  logic [LFSR_W-1:0] lfsr_a_step;
  logic [LFSR_W-1:0] lfsr_b_step;

  assign lfsr_a_step = lfsr_advance(
      lfsr_a_r, i_poly_a, i_top, i_fill_a, i_fill_a_step, steps, at_last, at_second, i_period_one
  );
  assign lfsr_b_step = lfsr_advance(
      lfsr_b_r, i_poly_b, i_top, i_fill_b, i_fill_b_step, steps, at_last, at_second, i_period_one
  );

  // Chip in symbol and symbol index, with the symbol phase command. Every
  // step count has its own sums, and the count picks one at the end because
  // it waits on the pending slew.
  logic signed [STEP_COUNTS-1:0][WRAPS-1:0][SUM_W-1:0] wrap_sum;
  logic [STEP_COUNTS-1:0][1:0] wrap_select;
  logic [STEP_COUNTS-1:0][SF_W-1:0] chip_in_sym_count;
  logic [STEP_COUNTS-1:0][SYM_INDEX_W-1:0] sym_index_count;
  logic [WRAPS-1:0][SYM_INDEX_W-1:0] index_sum;
  logic [SF_W-1:0] chip_in_sym_step;
  logic [SYM_INDEX_W-1:0] sym_index_step;

  always_comb begin
    for (int k = 0; k < WRAPS; k++) begin
      index_sum[k] = sym_index_r + i_index_step[k];
      for (int s = 0; s < STEP_COUNTS; s++) begin
        wrap_sum[s][k] = SUM_W'(chip_in_sym_r) + i_wrap_offset[k][s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < STEP_COUNTS; s++) begin
      if (wrap_sum[s][1][SUM_W-1]) wrap_select[s] = 2'd0;
      else if (wrap_sum[s][2][SUM_W-1]) wrap_select[s] = 2'd1;
      else if (wrap_sum[s][3][SUM_W-1]) wrap_select[s] = 2'd2;
      else wrap_select[s] = 2'd3;
      chip_in_sym_count[s] = wrap_sum[s][wrap_select[s]][SF_W-1:0];
      sym_index_count[s]   = index_sum[wrap_select[s]];
    end
  end

  // Pick the step count
  always_comb begin
    case (steps)
      2'd1: begin
        chip_in_sym_step = chip_in_sym_count[1];
        sym_index_step   = sym_index_count[1];
      end
      2'd2: begin
        chip_in_sym_step = chip_in_sym_count[2];
        sym_index_step   = sym_index_count[2];
      end
      default: begin
        chip_in_sym_step = chip_in_sym_count[0];
        sym_index_step   = sym_index_count[0];
      end
    endcase
  end

  // Prefetch buffer
  logic [CODE_ADDR_W-1:0] cur_addr;
  logic [CODE_ADDR_W-1:0] next_addr;
  logic [CODE_ADDR_W-1:0] after_addr;
  logic                   crossing;
  logic                   via_next;
  logic [CODE_WORD_W-1:0] cur_word_step;
  logic [CODE_WORD_W-1:0] next_word_step;
  logic                   next_valid_step;

  function automatic logic [CODE_ADDR_W-1:0] following(input logic [CODE_ADDR_W-1:0] addr,
                                                       input logic [CODE_ADDR_W-1:0] last);
    return (addr == last) ? '0 : addr + CODE_ADDR_W'(1);
  endfunction

  assign cur_addr   = epoch_r[BIT_W+:CODE_ADDR_W];
  assign next_addr  = following(cur_addr, i_last_word);
  assign after_addr = following(next_addr, i_last_word);

  // Find the word crossing of each step count from the old epoch. A step
  // that wraps the period lands in word 0, and any other step moves on by
  // one word when it carries out of the chip bits.
  logic cur_is_zero;
  logic next_is_zero;
  logic next_follows;
  logic wrap_one;
  logic wrap_two;
  logic carry_one;
  logic carry_two;

  assign cur_is_zero  = (cur_addr == '0);
  assign next_is_zero = (next_addr == '0);
  assign next_follows = (next_addr == cur_addr + CODE_ADDR_W'(1));
  assign wrap_one     = at_last;
  assign wrap_two     = at_last || at_second;
  assign carry_one    = &epoch_r[BIT_W-1:0];
  assign carry_two    = &epoch_r[BIT_W-1:1];

  always_comb begin
    case (steps)
      2'd1: begin
        crossing = wrap_one ? !cur_is_zero : carry_one;
        via_next = wrap_one ? (!cur_is_zero && next_is_zero) : (carry_one && next_follows);
      end
      2'd2: begin
        crossing = wrap_two ? !cur_is_zero : carry_two;
        via_next = wrap_two ? (!cur_is_zero && next_is_zero) : (carry_two && next_follows);
      end
      default: begin
        crossing = 1'b0;
        via_next = 1'b0;
      end
    endcase
  end

  // Move to the next word on a crossing. Words 0 and 1 come from the head
  // registers, so a period wrap never waits for the RAM.
  always_comb begin
    cur_word_step   = cur_word_r;
    next_word_step  = next_word_r;
    next_valid_step = next_valid_r;
    if (via_next) begin
      cur_word_step   = next_word_r;
      next_word_step  = (after_addr == '0) ? i_head0 : i_head1;
      next_valid_step = (after_addr < CODE_ADDR_W'(2));
    end else if (crossing) begin
      cur_word_step   = i_head0;
      next_word_step  = i_head1;
      next_valid_step = 1'b1;
    end
  end

  // Match the write and the read data against every word the buffers can
  // hold next, ahead of the choice of the next state. The addresses after a
  // wrap are word 0 and the word after it.
  logic [CODE_ADDR_W-1:0] wrap_next_addr;
  logic                   write_at_cur;
  logic                   write_at_next;
  logic                   write_at_after;
  logic                   write_at_wrap;
  logic                   write_at_wrap_next;
  logic                   fill_at_next;
  logic                   fill_at_after;
  logic                   fill_at_wrap_next;
  logic                   step_write_cur;
  logic                   step_write_next;
  logic                   step_fill_next;

  assign wrap_next_addr     = following('0, i_last_word);
  assign write_at_cur       = i_write.valid && (i_write.addr == cur_addr);
  assign write_at_next      = i_write.valid && (i_write.addr == next_addr);
  assign write_at_after     = i_write.valid && (i_write.addr == after_addr);
  assign write_at_wrap      = i_write.valid && (i_write.addr == '0);
  assign write_at_wrap_next = i_write.valid && (i_write.addr == wrap_next_addr);
  assign fill_at_next       = i_fill_valid && (i_fill_addr == next_addr);
  assign fill_at_after      = i_fill_valid && (i_fill_addr == after_addr);
  assign fill_at_wrap_next  = i_fill_valid && (i_fill_addr == wrap_next_addr);

  always_comb begin
    if (via_next) begin
      step_write_cur  = write_at_next;
      step_write_next = write_at_after;
      step_fill_next  = fill_at_after;
    end else if (crossing) begin
      step_write_cur  = write_at_wrap;
      step_write_next = write_at_wrap_next;
      step_fill_next  = fill_at_wrap_next;
    end else begin
      step_write_cur  = write_at_cur;
      step_write_next = write_at_next;
      step_fill_next  = fill_at_next;
    end
  end

  // Exports for a copy
  assign o_step_lfsr_a      = lfsr_a_step;
  assign o_step_lfsr_b      = lfsr_b_step;
  assign o_step_epoch       = epoch_step;
  assign o_step_chip_in_sym = chip_in_sym_step;
  assign o_step_sym_index   = sym_index_step;
  assign o_step_cur_word    = cur_word_step;
  assign o_step_next_word   = next_word_step;
  assign o_step_next_valid  = next_valid_step;
  assign o_step_write_cur   = step_write_cur;
  assign o_step_write_next  = step_write_next;
  assign o_step_fill_next   = step_fill_next;
  assign o_step_slew        = i_slew_valid ? slew_r + SLEW_W'(i_slew) : slew_r - slew_used;

  // Flag a stepped slew of 0 or 1. Without a slew command the flags come from
  // compares of the old slew, so they do not wait on the subtraction.
  always_comb begin
    if (i_slew_valid) begin
      o_step_slew_zero = (o_step_slew == '0);
      o_step_slew_one  = (o_step_slew == SLEW_W'(1));
    end else begin
      case (slew_used)
        SLEW_W'(1): begin
          o_step_slew_zero = slew_one_r;
          o_step_slew_one  = (slew_r == SLEW_W'(2));
        end
        SLEW_W'(2): begin
          o_step_slew_zero = (slew_r == SLEW_W'(2));
          o_step_slew_one  = (slew_r == SLEW_W'(3));
        end
        -SLEW_W'(1): begin
          o_step_slew_zero = (slew_r == -SLEW_W'(1));
          o_step_slew_one  = slew_zero_r;
        end
        default: begin
          o_step_slew_zero = slew_zero_r;
          o_step_slew_one  = slew_one_r;
        end
      endcase
    end
  end

  // Select the next state. A reload puts word 1 behind word 0 even for a
  // period of one word, where the next word is never read.
  logic [CODE_WORD_W-1:0] cur_word_sel;
  logic [CODE_WORD_W-1:0] next_word_sel;
  logic                   next_valid_sel;
  logic                   write_cur_sel;
  logic                   write_next_sel;
  logic                   fill_next_sel;

  always_comb begin
    if (i_reload) begin
      lfsr_a_nxt      = i_fill_a;
      lfsr_b_nxt      = i_fill_b;
      epoch_nxt       = '0;
      chip_in_sym_nxt = '0;
      sym_index_nxt   = '0;
      cur_word_sel    = i_head0;
      next_word_sel   = i_head1;
      next_valid_sel  = 1'b1;
      write_cur_sel   = write_at_wrap;
      write_next_sel  = write_at_wrap_next;
      fill_next_sel   = fill_at_wrap_next;
      slew_nxt        = '0;
      slew_zero_nxt   = 1'b1;
      slew_one_nxt    = 1'b0;
    end else if (i_load) begin
      lfsr_a_nxt      = i_load_lfsr_a;
      lfsr_b_nxt      = i_load_lfsr_b;
      epoch_nxt       = i_load_epoch;
      chip_in_sym_nxt = i_load_chip_in_sym;
      sym_index_nxt   = i_load_sym_index;
      cur_word_sel    = i_load_cur_word;
      next_word_sel   = i_load_next_word;
      next_valid_sel  = i_load_next_valid;
      write_cur_sel   = i_load_write_cur;
      write_next_sel  = i_load_write_next;
      fill_next_sel   = i_load_fill_next;
      slew_nxt        = i_load_slew;
      slew_zero_nxt   = i_load_slew_zero;
      slew_one_nxt    = i_load_slew_one;
    end else if (i_hold) begin
      lfsr_a_nxt      = lfsr_a_r;
      lfsr_b_nxt      = lfsr_b_r;
      epoch_nxt       = epoch_r;
      chip_in_sym_nxt = chip_in_sym_r;
      sym_index_nxt   = sym_index_r;
      cur_word_sel    = cur_word_r;
      next_word_sel   = next_word_r;
      next_valid_sel  = next_valid_r;
      write_cur_sel   = write_at_cur;
      write_next_sel  = write_at_next;
      fill_next_sel   = fill_at_next;
      slew_nxt        = slew_r;
      slew_zero_nxt   = slew_zero_r;
      slew_one_nxt    = slew_one_r;
    end else begin
      lfsr_a_nxt      = lfsr_a_step;
      lfsr_b_nxt      = lfsr_b_step;
      epoch_nxt       = epoch_step;
      chip_in_sym_nxt = chip_in_sym_step;
      sym_index_nxt   = sym_index_step;
      cur_word_sel    = cur_word_step;
      next_word_sel   = next_word_step;
      next_valid_sel  = next_valid_step;
      write_cur_sel   = step_write_cur;
      write_next_sel  = step_write_next;
      fill_next_sel   = step_fill_next;
      slew_nxt        = o_step_slew;
      slew_zero_nxt   = o_step_slew_zero;
      slew_one_nxt    = o_step_slew_one;
    end
  end

  // Take read data and snoop writes on the new buffer. A write of fewer than eight bytes leaves an
  // empty next buffer empty, so the buffer reads the merged word from the RAM.
  always_comb begin
    cur_word_nxt   = cur_word_sel;
    next_word_nxt  = next_word_sel;
    next_valid_nxt = next_valid_sel;
    if (!next_valid_sel && fill_next_sel) begin
      next_word_nxt  = i_fill_data;
      next_valid_nxt = 1'b1;
    end
    if (write_next_sel) begin
      next_word_nxt = code_merge(next_word_nxt, i_write.data, i_write.strb);
      if (&i_write.strb) next_valid_nxt = 1'b1;
    end
    if (write_cur_sel) begin
      cur_word_nxt = code_merge(cur_word_sel, i_write.data, i_write.strb);
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_a_r      <= '0;
      lfsr_b_r      <= '0;
      epoch_r       <= '0;
      chip_in_sym_r <= '0;
      sym_index_r   <= '0;
      next_valid_r  <= 1'b0;
      slew_r        <= '0;
      slew_zero_r   <= 1'b1;
      slew_one_r    <= 1'b0;
    end else begin
      lfsr_a_r      <= lfsr_a_nxt;
      lfsr_b_r      <= lfsr_b_nxt;
      epoch_r       <= epoch_nxt;
      chip_in_sym_r <= chip_in_sym_nxt;
      sym_index_r   <= sym_index_nxt;
      next_valid_r  <= next_valid_nxt;
      slew_r        <= slew_nxt;
      slew_zero_r   <= slew_zero_nxt;
      slew_one_r    <= slew_one_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cur_word_r  <= cur_word_nxt;
    next_word_r <= next_word_nxt;
  end

  // Fetch request for the next word
  assign o_req = i_stored && !next_valid_r;
  assign o_req_addr = next_addr;

  // Chip outputs
  logic [BIT_W-1:0] bit_index;
  logic             stored_chip;
  logic             stored_after;
  logic             lfsr_after;

  assign bit_index   = epoch_r[BIT_W-1:0];
  assign stored_chip = cur_word_r[bit_index];
  assign lfsr_after  = at_last ? (i_fill_a[0] ^ i_fill_b[0]) : (lfsr_a_r[1] ^ lfsr_b_r[1]);

  always_comb begin
    if (at_last) stored_after = i_head0[0];
    else if (bit_index == BIT_W'(CODE_WORD_W - 1)) stored_after = next_word_r[0];
    else stored_after = cur_word_r[bit_index+BIT_W'(1)];
  end

  assign o_chip.chip        = i_stored ? stored_chip : (lfsr_a_r[0] ^ lfsr_b_r[0]);
  assign o_chip.sym_start   = (chip_in_sym_r == '0);
  assign o_chip.sym_mid     = (chip_in_sym_r == i_sym_mid);
  assign o_chip.chip_in_sym = chip_in_sym_r;
  assign o_chip.sym_index   = sym_index_r;
  assign o_chip.epoch       = epoch_r;
  assign o_pair             = {i_stored ? stored_after : lfsr_after, o_chip.chip};

`ifndef SYNTHESIS
  // Counters in range
  a_epoch_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg_ok |-> (epoch_r < i_period))
  else $error("snf_code_gen: epoch %0d not below the period %0d", epoch_r, i_period);

  a_chip_in_sym_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg_ok |-> (chip_in_sym_r < i_sf))
  else $error("snf_code_gen: chip_in_sym %0d not below SF %0d", chip_in_sym_r, i_sf);

  // Prefetch never dry
  a_prefetch_dry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cfg_ok && i_stored && !i_reload && !i_load && !i_hold && via_next) |-> next_valid_r)
  else $error("snf_code_gen: prefetch buffer ran dry at epoch %0d", epoch_r);

  a_pair_dry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cfg_ok && i_stored && i_double && !at_last && (bit_index == BIT_W'(CODE_WORD_W - 1)))
      |-> next_valid_r)
  else $error("snf_code_gen: second reference chip read from an empty buffer");

  // Only one kind of step at a time
  a_one_step_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_strobe && i_double))
  else $error("snf_code_gen: strobe and double step together");

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_slew_valid))
  else $error("snf_code_gen: load and slew in one cycle");

  // Slew flags match the slew
  a_slew_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slew_zero_r == (slew_r == '0)) && (slew_one_r == (slew_r == SLEW_W'(1))))
  else $error("snf_code_gen: slew flags %0d %0d for slew %0d", slew_zero_r, slew_one_r, slew_r);

  // Pending slew fits its counter
  a_slew_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_slew_valid && !i_reload && !i_hold) |->
      ((slew_r[SLEW_W-1] != i_slew[CODE_PHASE_W]) || (o_step_slew[SLEW_W-1] == slew_r[SLEW_W-1])))
  else $error("snf_code_gen: pending slew overflow");
`endif

endmodule
