// Sunfish-DSSS code generators

module snf_code
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and stored code, of which only the code fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t        i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        i_cfg_update,
    input code_write_t i_code_write,

    // Steps
    input logic [NUM_FINGERS-1:0] i_strobe,

    // Commands
    input  gen_cmd_t       i_cmd,
    input  logic           i_cmd_valid,
    output logic           o_cmd_ready,
    input  sym_phase_cmd_t i_sym_phase,

    // Acquisition reference
    input  logic       i_ref_req,
    output ref_chips_t o_ref,

    // Chips
    output code_chip_t [NUM_GENS-1:0] o_chip
);

  localparam int SLEW_W = CODE_PHASE_W + 2;
  localparam int SUM_W = SF_W + 3;
  localparam int WRAPS = 4;
  localparam int BIT_W = $clog2(CODE_WORD_W);
  localparam int NUM_REQS = NUM_GENS + 1;
  localparam int REQ_W = $clog2(NUM_REQS);
  localparam int REQ_JUMP = NUM_GENS;
  localparam int MIN_DEGREE = 2;
  localparam int STEP_COUNTS = 3;

  // Decode the configuration
  logic [LFSR_W-1:0] mask;
  logic [LFSR_W-1:0] top;
  logic [LFSR_W-1:0] poly_a;
  logic [LFSR_W-1:0] poly_b;
  logic [LFSR_W-1:0] fill_a;
  logic [LFSR_W-1:0] fill_b;
  logic [LFSR_W-1:0] fill_a_step;
  logic [LFSR_W-1:0] fill_b_step;
  logic              cfg_legal;
  logic              cfg_ok;

  always_comb begin
    for (int i = 0; i < LFSR_W; i++) begin
      mask[i] = (i < int'(i_cfg.lfsr_degree));
      top[i]  = (i == int'(i_cfg.lfsr_degree) - 1);
    end
  end

  assign poly_a = i_cfg.lfsr_a_poly & mask;
  assign poly_b = i_cfg.lfsr_b_poly & mask;
  assign fill_a = i_cfg.lfsr_a_fill & mask;
  assign fill_b = i_cfg.lfsr_b_fill & mask;
  assign fill_a_step = (fill_a >> 1) | ((^(fill_a & poly_a)) ? top : '0);
  assign fill_b_step = (fill_b >> 1) | ((^(fill_b & poly_b)) ? top : '0);

  assign cfg_legal = (i_cfg.code_period != '0) && (i_cfg.sf != '0) &&
      (i_cfg.stored_code ? (i_cfg.code_period <= CODE_PHASE_W'(CODE_CHIPS)) :
                           ((i_cfg.lfsr_degree >= 5'(MIN_DEGREE)) &&
                            (i_cfg.lfsr_degree <= 5'(LFSR_W))));
  assign cfg_ok = cfg_legal && !i_cfg_update;

  // Period and symbol constants, one cycle behind the configuration
  logic [CODE_PHASE_W-1:0]                             period_last_r;
  logic [CODE_PHASE_W-1:0]                             period_second_r;
  logic                                                period_one_r;
  logic [ CODE_ADDR_W-1:0]                             last_word_r;
  logic [       SUM_W-1:0]                             sf_wide;
  logic [       SUM_W-1:0]                             delta;
  logic [ SYM_INDEX_W-1:0]                             index_offset;
  logic [       WRAPS-1:0][      SUM_W-1:0]            wrap_base;
  logic [       WRAPS-1:0][STEP_COUNTS-1:0][SUM_W-1:0] wrap_offset_r;
  logic [       WRAPS-1:0][SYM_INDEX_W-1:0]            index_step_r;

  assign sf_wide = SUM_W'(i_cfg.sf);
  assign delta = i_sym_phase.valid ? SUM_W'(i_sym_phase.delta) : '0;
  assign index_offset = i_sym_phase.valid ? i_sym_phase.index_offset : '0;

  // Wrap candidates k = +1, 0, -1, -2: k * SF - delta and index_offset - k
  assign wrap_base[0] = sf_wide - delta;
  assign wrap_base[1] = -delta;
  assign wrap_base[2] = -sf_wide - delta;
  assign wrap_base[3] = -(sf_wide << 1) - delta;

  // Add each step count of 0 to 2 ahead, so the generators add no step count
  // after their slew decides it.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < WRAPS; k++) begin
      for (int s = 0; s < STEP_COUNTS; s++) wrap_offset_r[k][s] <= wrap_base[k] + SUM_W'(s);
    end
  end

  always_ff @(posedge i_clk) begin
    period_last_r   <= i_cfg.code_period - CODE_PHASE_W'(1);
    period_second_r <= i_cfg.code_period - CODE_PHASE_W'(2);
    period_one_r    <= (i_cfg.code_period == CODE_PHASE_W'(1));
    last_word_r     <= CODE_ADDR_W'((i_cfg.code_period - CODE_PHASE_W'(1)) >> BIT_W);
    index_step_r[0] <= index_offset - SYM_INDEX_W'(1);
    index_step_r[1] <= index_offset;
    index_step_r[2] <= index_offset + SYM_INDEX_W'(1);
    index_step_r[3] <= index_offset + SYM_INDEX_W'(2);
  end

  // Head words of the stored code, kept equal to RAM words 0 and 1
  logic [CODE_WORD_W-1:0] head0_r;
  logic [CODE_WORD_W-1:0] head1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head0_r <= '0;
      head1_r <= '0;
    end else if (i_code_write.valid) begin
      if (i_code_write.addr == CODE_ADDR_W'(0)) begin
        head0_r <= code_merge(head0_r, i_code_write.data, i_code_write.strb);
      end
      if (i_code_write.addr == CODE_ADDR_W'(1)) begin
        head1_r <= code_merge(head1_r, i_code_write.data, i_code_write.strb);
      end
    end
  end

  // Read requests
  logic [   NUM_REQS-1:0]                  req;
  logic [   NUM_REQS-1:0][CODE_ADDR_W-1:0] req_addr;
  logic [   NUM_REQS-1:0]                  req_ok;
  logic [   NUM_REQS-1:0]                  in_flight_r;
  logic [      REQ_W-1:0]                  pointer_r;
  logic [      REQ_W-1:0]                  grant;
  logic                                    grant_valid;
  logic [      REQ_W-1:0]                  candidate;
  logic                                    read_valid_r;
  logic [CODE_ADDR_W-1:0]                  read_addr_r;
  logic [CODE_WORD_W-1:0]                  read_data;

  // Skip a requester whose word is in flight or is being written, because the
  // write reaches its buffer directly and the RAM forbids a read of the same
  // address in that cycle.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      req_ok[r] = req[r] && !in_flight_r[r] &&
          !(i_code_write.valid && (i_code_write.addr == req_addr[r]));
    end
  end

  // Round-robin grant from the pointer
  always_comb begin
    grant = '0;
    grant_valid = 1'b0;
    candidate = '0;
    for (int offset = NUM_REQS - 1; offset >= 0; offset--) begin
      if (int'(pointer_r) + offset >= NUM_REQS) begin
        candidate = pointer_r + REQ_W'(offset - NUM_REQS);
      end else begin
        candidate = pointer_r + REQ_W'(offset);
      end
      if (req_ok[candidate]) begin
        grant = candidate;
        grant_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r    <= '0;
      in_flight_r  <= '0;
      read_valid_r <= 1'b0;
      read_addr_r  <= '0;
    end else begin
      in_flight_r  <= '0;
      read_valid_r <= grant_valid;
      if (grant_valid) begin
        in_flight_r[grant] <= 1'b1;
        read_addr_r        <= req_addr[grant];
        pointer_r          <= (grant == REQ_W'(NUM_REQS - 1)) ? '0 : grant + REQ_W'(1);
      end
    end
  end

  // Stored code memory
  snf_ram_1r1w #(
      .DEPTH(CODE_WORDS),
      .WIDTH(CODE_WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_code_write.valid),
      .i_waddr(i_code_write.addr),
      .i_wdata(i_code_write.data),
      .i_wmask(code_mask(i_code_write.strb)),
      .i_re   (grant_valid),
      .i_raddr(req_addr[grant]),
      .o_rdata(read_data)
  );

  // Command decode
  logic                accept;
  logic                jump_start;
  logic                jump_busy;
  logic                jump_done;
  logic [   GEN_W-1:0] target_r;
  logic [NUM_GENS-1:0] gen_reload;
  logic [NUM_GENS-1:0] gen_slew;
  logic [NUM_GENS-1:0] gen_load;
  logic [NUM_GENS-1:0] gen_hold;
  logic [NUM_GENS-1:0] gen_strobe;
  logic [NUM_GENS-1:0] gen_double;
  logic [NUM_GENS-1:0] jump_load;

  assign o_cmd_ready = !jump_busy && !i_cfg_update;
  assign accept = i_cmd_valid && o_cmd_ready;
  assign jump_start = accept && (i_cmd.op == GEN_JUMP) && (i_cmd.gen < GEN_W'(NUM_GENS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) target_r <= '0;
    else if (jump_start) target_r <= i_cmd.gen;
  end

  always_comb begin
    for (int g = 0; g < NUM_GENS; g++) begin
      gen_reload[g] = i_cfg_update || (accept && (i_cmd.op == GEN_RESET) && (i_cmd.gen == GEN_W'(g)));
      gen_slew[g] = accept && (i_cmd.op == GEN_SLEW) && (i_cmd.gen == GEN_W'(g));
      jump_load[g] = jump_done && (target_r == GEN_W'(g));
      gen_load[g] = jump_load[g] ||
          (accept && (i_cmd.op == GEN_COPY) && (i_cmd.gen == GEN_W'(g)) &&
           (i_cmd.source < GEN_W'(NUM_GENS)));
      gen_hold[g] = (jump_busy && (target_r == GEN_W'(g))) ||
          (jump_start && (i_cmd.gen == GEN_W'(g)));
      gen_strobe[g] = (g < NUM_FINGERS) ? i_strobe[g%NUM_FINGERS] : 1'b0;
      gen_double[g] = (g == GEN_ACQ) ? i_ref_req : 1'b0;
    end
  end

  // Jump engine
  logic [      LFSR_W-1:0] jump_lfsr_a;
  logic [      LFSR_W-1:0] jump_lfsr_b;
  logic [CODE_PHASE_W-1:0] jump_epoch;
  logic [ CODE_WORD_W-1:0] jump_cur_word;
  logic [ CODE_WORD_W-1:0] jump_next_word;
  logic                    jump_next_valid;

  snf_code_jump u_jump (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (jump_start),
      .i_phase     (i_cmd.phase),
      .i_abort     (i_cfg_update),
      .i_stored    (i_cfg.stored_code),
      .i_degree    (i_cfg.lfsr_degree),
      .i_period    (i_cfg.code_period),
      .i_mask      (mask),
      .i_top       (top),
      .i_poly_a    (poly_a),
      .i_poly_b    (poly_b),
      .i_fill_a    (fill_a),
      .i_fill_b    (fill_b),
      .i_last_word (last_word_r),
      .i_fill_valid(read_valid_r),
      .i_fill_addr (read_addr_r),
      .i_fill_data (read_data),
      .i_write     (i_code_write),
      .o_req       (req[REQ_JUMP]),
      .o_req_addr  (req_addr[REQ_JUMP]),
      .o_busy      (jump_busy),
      .o_done      (jump_done),
      .o_lfsr_a    (jump_lfsr_a),
      .o_lfsr_b    (jump_lfsr_b),
      .o_epoch     (jump_epoch),
      .o_cur_word  (jump_cur_word),
      .o_next_word (jump_next_word),
      .o_next_valid(jump_next_valid)
  );

  // Generators
  logic [NUM_GENS-1:0][      LFSR_W-1:0] step_lfsr_a;
  logic [NUM_GENS-1:0][      LFSR_W-1:0] step_lfsr_b;
  logic [NUM_GENS-1:0][CODE_PHASE_W-1:0] step_epoch;
  logic [NUM_GENS-1:0][        SF_W-1:0] step_chip_in_sym;
  logic [NUM_GENS-1:0][ SYM_INDEX_W-1:0] step_sym_index;
  logic [NUM_GENS-1:0][ CODE_WORD_W-1:0] step_cur_word;
  logic [NUM_GENS-1:0][ CODE_WORD_W-1:0] step_next_word;
  logic [NUM_GENS-1:0]                   step_next_valid;
  logic [NUM_GENS-1:0][      SLEW_W-1:0] step_slew;
  logic [NUM_GENS-1:0]                   step_slew_zero;
  logic [NUM_GENS-1:0]                   step_slew_one;
  logic [NUM_GENS-1:0]                   step_write_cur;
  logic [NUM_GENS-1:0]                   step_write_next;
  logic [NUM_GENS-1:0]                   step_fill_next;
  logic [NUM_GENS-1:0][             1:0] pair;
  logic [   GEN_W-1:0]                   source;

  assign source = i_cmd.source;

  // Match the write and the read data against the words of a jump load
  logic [CODE_ADDR_W-1:0] jump_cur_addr;
  logic [CODE_ADDR_W-1:0] jump_next_addr;
  logic                   jump_write_cur;
  logic                   jump_write_next;
  logic                   jump_fill_next;

  assign jump_cur_addr   = jump_epoch[BIT_W+:CODE_ADDR_W];
  assign jump_next_addr  = (jump_cur_addr == last_word_r) ? '0 : jump_cur_addr + CODE_ADDR_W'(1);
  assign jump_write_cur  = i_code_write.valid && (i_code_write.addr == jump_cur_addr);
  assign jump_write_next = i_code_write.valid && (i_code_write.addr == jump_next_addr);
  assign jump_fill_next  = read_valid_r && (read_addr_r == jump_next_addr);

  for (genvar g = 0; g < NUM_GENS; g++) begin : g_gen
    logic        [      LFSR_W-1:0] load_lfsr_a;
    logic        [      LFSR_W-1:0] load_lfsr_b;
    logic        [CODE_PHASE_W-1:0] load_epoch;
    logic        [        SF_W-1:0] load_chip_in_sym;
    logic        [ SYM_INDEX_W-1:0] load_sym_index;
    logic        [ CODE_WORD_W-1:0] load_cur_word;
    logic        [ CODE_WORD_W-1:0] load_next_word;
    logic                           load_next_valid;
    logic signed [      SLEW_W-1:0] load_slew;
    logic                           load_slew_zero;
    logic                           load_slew_one;
    logic                           load_write_cur;
    logic                           load_write_next;
    logic                           load_fill_next;

    // Load from the jump engine or the copy source
    always_comb begin
      if (jump_load[g]) begin
        load_lfsr_a      = jump_lfsr_a;
        load_lfsr_b      = jump_lfsr_b;
        load_epoch       = jump_epoch;
        load_chip_in_sym = '0;
        load_sym_index   = '0;
        load_cur_word    = jump_cur_word;
        load_next_word   = jump_next_word;
        load_next_valid  = jump_next_valid;
        load_slew        = '0;
        load_slew_zero   = 1'b1;
        load_slew_one    = 1'b0;
        load_write_cur   = jump_write_cur;
        load_write_next  = jump_write_next;
        load_fill_next   = jump_fill_next;
      end else begin
        load_lfsr_a      = step_lfsr_a[source];
        load_lfsr_b      = step_lfsr_b[source];
        load_epoch       = step_epoch[source];
        load_chip_in_sym = step_chip_in_sym[source];
        load_sym_index   = step_sym_index[source];
        load_cur_word    = step_cur_word[source];
        load_next_word   = step_next_word[source];
        load_next_valid  = step_next_valid[source];
        load_slew        = step_slew[source];
        load_slew_zero   = step_slew_zero[source];
        load_slew_one    = step_slew_one[source];
        load_write_cur   = step_write_cur[source];
        load_write_next  = step_write_next[source];
        load_fill_next   = step_fill_next[source];
      end
    end

    snf_code_gen #(
        .SLEW_W(SLEW_W),
        .SUM_W (SUM_W)
    ) u_gen (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_stored          (i_cfg.stored_code),
        .i_poly_a          (poly_a),
        .i_poly_b          (poly_b),
        .i_top             (top),
        .i_fill_a          (fill_a),
        .i_fill_b          (fill_b),
        .i_fill_a_step     (fill_a_step),
        .i_fill_b_step     (fill_b_step),
        .i_period          (i_cfg.code_period),
        .i_period_last     (period_last_r),
        .i_period_second   (period_second_r),
        .i_period_one      (period_one_r),
        .i_last_word       (last_word_r),
        .i_sf              (i_cfg.sf),
        .i_sym_mid         (i_cfg.sf >> 1),
        .i_wrap_offset     (wrap_offset_r),
        .i_index_step      (index_step_r),
        .i_cfg_ok          (cfg_ok),
        .i_head0           (head0_r),
        .i_head1           (head1_r),
        .i_strobe          (gen_strobe[g]),
        .i_double          (gen_double[g]),
        .i_hold            (gen_hold[g]),
        .i_reload          (gen_reload[g]),
        .i_slew_valid      (gen_slew[g]),
        .i_slew            (i_cmd.slew),
        .i_load            (gen_load[g]),
        .i_load_lfsr_a     (load_lfsr_a),
        .i_load_lfsr_b     (load_lfsr_b),
        .i_load_epoch      (load_epoch),
        .i_load_chip_in_sym(load_chip_in_sym),
        .i_load_sym_index  (load_sym_index),
        .i_load_cur_word   (load_cur_word),
        .i_load_next_word  (load_next_word),
        .i_load_next_valid (load_next_valid),
        .i_load_slew       (load_slew),
        .i_load_slew_zero  (load_slew_zero),
        .i_load_slew_one   (load_slew_one),
        .i_load_write_cur  (load_write_cur),
        .i_load_write_next (load_write_next),
        .i_load_fill_next  (load_fill_next),
        .i_fill_valid      (read_valid_r),
        .i_fill_addr       (read_addr_r),
        .i_fill_data       (read_data),
        .i_write           (i_code_write),
        .o_req             (req[g]),
        .o_req_addr        (req_addr[g]),
        .o_chip            (o_chip[g]),
        .o_pair            (pair[g]),
        .o_step_lfsr_a     (step_lfsr_a[g]),
        .o_step_lfsr_b     (step_lfsr_b[g]),
        .o_step_epoch      (step_epoch[g]),
        .o_step_chip_in_sym(step_chip_in_sym[g]),
        .o_step_sym_index  (step_sym_index[g]),
        .o_step_cur_word   (step_cur_word[g]),
        .o_step_next_word  (step_next_word[g]),
        .o_step_next_valid (step_next_valid[g]),
        .o_step_slew       (step_slew[g]),
        .o_step_slew_zero  (step_slew_zero[g]),
        .o_step_slew_one   (step_slew_one[g]),
        .o_step_write_cur  (step_write_cur[g]),
        .o_step_write_next (step_write_next[g]),
        .o_step_fill_next  (step_fill_next[g])
    );
  end

  // Acquisition reference, one cycle after the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ref.valid <= 1'b0;
      o_ref.chips <= '0;
    end else begin
      o_ref.valid <= i_ref_req;
      o_ref.chips <= pair[GEN_ACQ];
    end
  end

`ifndef SYNTHESIS
  localparam int CODE_CFG_W = CODE_PHASE_W + 4 * LFSR_W + SF_W + 6;

  logic [CODE_CFG_W-1:0] code_cfg;

  assign code_cfg = {
    i_cfg.stored_code,
    i_cfg.sf,
    i_cfg.code_period,
    i_cfg.lfsr_degree,
    i_cfg.lfsr_a_poly,
    i_cfg.lfsr_a_fill,
    i_cfg.lfsr_b_poly,
    i_cfg.lfsr_b_fill
  };

  // Command handshake
  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cmd_valid && !o_cmd_ready) |=> (i_cmd_valid && $stable(
      i_cmd
  )))
  else $error("snf_code: command dropped or changed before it was accepted");

  a_cmd_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> ((i_cmd.gen < GEN_W'(NUM_GENS)) &&
                       ((i_cmd.op != GEN_COPY) || (i_cmd.source < GEN_W'(NUM_GENS))) &&
                       (i_cmd.op inside {GEN_COPY, GEN_SLEW, GEN_JUMP, GEN_RESET})))
  else
    $error(
        "snf_code: illegal command op %0d gen %0d source %0d", i_cmd.op, i_cmd.gen, i_cmd.source
    );

  a_jump_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cfg_ok && i_cmd_valid && (i_cmd.op == GEN_JUMP)) |-> (i_cmd.phase < i_cfg.code_period))
  else $error("snf_code: jump to phase %0d outside the period", i_cmd.phase);

  a_acq_slew_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && (i_cmd.op == GEN_SLEW) && (i_cmd.gen == GEN_W'(GEN_ACQ))) |-> !i_cmd.slew[CODE_PHASE_W])
  else $error("snf_code: negative slew of the acquisition generator");

  // No step of a generator while it jumps
  for (genvar g = 0; g < NUM_GENS; g++) begin : g_jump_check
    a_no_step_in_jump :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        gen_hold[g] |-> !(gen_strobe[g] || gen_double[g]))
    else $error("snf_code: generator %0d stepped during its jump", g);
  end

  // Configuration changes only with an update or a reset. A cycle that follows an edge in reset is
  // not checked, because a reset of one edge changes the configuration without an update.
  a_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !i_cfg_update |-> $stable(
      code_cfg
  ))
  else $error("snf_code: configuration changed without i_cfg_update");

  a_cfg_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg_update |-> cfg_legal)
  else $error("snf_code: illegal code configuration applied");
`endif

endmodule
