// Sunfish-DSSS symbol boundary bank

module snf_symbol_bank
  import snf_pkg::*;
#(
    parameter int ACC_W = SAMPLE_W + SF_W,
    parameter int W = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                             i_clear,
    input logic        [          SF_W-1:0] i_sf,
    input logic                             i_dqpsk,
    input logic signed [               5:0] i_shift,
    input logic        [DATA_SYMBOLS_W-1:0] i_data_symbols,

    // Carrier turn per symbol left in the chips, 4096 = 2 pi
    input logic signed [ANGLE_W-1:0] i_afc_phase,

    input logic i_uw_found,
    input logic [FINGER_W-1:0] i_main_finger,
    input logic [NUM_FINGERS-1:0] i_locked,

    // Chips of every finger
    input logic    [NUM_FINGERS-1:0]                  i_chip_valid,
    input sample_t [NUM_FINGERS-1:0]                  i_chip,
    input logic    [NUM_FINGERS-1:0][       SF_W-1:0] i_chip_in_sym,
    input logic    [NUM_FINGERS-1:0][SYM_INDEX_W-1:0] i_sym_index,

    // Combined data decisions that are not erasures
    input logic                          i_decide_valid,
    input logic        [SYM_INDEX_W-1:0] i_decide_index,
    input logic signed [    ANGLE_W-1:0] i_decide_phase,

    // Timing step of the loop, and one due in the next cycle
    input logic i_step_valid,
    input logic i_step_due,

    // Frame move at the frame point, and the decision with or without a move
    output logic                 o_command_valid,
    output logic signed [SF_W:0] o_command_delta,
    output logic                 o_decided,

    // Symbols from the frame point past the last one the time stamp uses
    output logic [SYM_INDEX_W-1:0] o_hold_symbols
);

  localparam int SLOTS = 16;
  localparam int SLOT_W = 4;
  localparam int CHIPS = 2 * W;
  localparam int ENTRIES = 2 * W + 1;
  localparam int POS_W = $clog2(CHIPS + 1);
  localparam int WIDTH_W = $clog2(W + 1);
  localparam int PAIR_W = 5;
  localparam int ADDR_W = 7;
  localparam int LEAD_SF_LOG2 = 8;
  localparam int EARLY_SF_LOG2 = 4;
  localparam int EARLY_SYMBOLS = 32;
  localparam int DEPTH = 1 << ADDR_W;
  localparam int RAM_W = 64;
  localparam int STEPS_W = 16;
  localparam int CURVE_W = POS_W + 1;
  localparam int DIR_W = 8;
  localparam int DOT_W = SAMPLE_W + DIR_W + 1;
  localparam int TERM_W = DOT_W + 1;
  localparam int SUM_W = 32;
  localparam int KEY_W = $clog2(ENTRIES);
  localparam int STAMP_INDEX_BITS = 23;
  localparam int QUEUE_W = 3;
  localparam int FINGERS = NUM_FINGERS;

  typedef logic signed [STEPS_W-1:0] steps_t;
  typedef logic signed [DIR_W-1:0] dir_t;
  typedef logic [3:0] scale_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [SYM_INDEX_W-1:0] index_t;

  // Configuration
  logic [SF_W-1:0] last_chip_r;
  logic [SF_W-1:0] second_last_r;
  logic [SF_W-1:0] window_chip_r;
  logic [SF_W-1:0] frame_chip_r;
  logic [SF_W-1:0] arm_limit_r;
  index_t frame_symbol_r;
  index_t early_symbol_r;
  logic enabled_r;
  logic early_on_r;
  logic [WIDTH_W-1:0] width_r;
  logic [POS_W-1:0] chips_r;
  logic [1:0] layout_r;
  logic [SLOT_W-1:0] slot_mask_r;
  logic [ENTRIES-1:0] last_entry_r;
  logic [4:0] sf_log2;
  logic [DATA_SYMBOLS_W-1:0] stamp_limit;
  logic [DATA_SYMBOLS_W-1:0] last_symbol;
  logic [DATA_SYMBOLS_W-1:0] lead;
  logic [DATA_SYMBOLS_W-1:0] early;
  logic [WIDTH_W-1:0] width;

  always_comb begin
    sf_log2 = '0;
    for (int b = 0; b < SF_W; b++) begin
      if (i_sf[b]) sf_log2 = 5'(b);
    end
    stamp_limit = DATA_SYMBOLS_W'((1 << (STAMP_INDEX_BITS - 32'(sf_log2))) - 1);
    last_symbol = (i_data_symbols - 1'b1 < stamp_limit) ? i_data_symbols - 1'b1 : stamp_limit;
    lead = (sf_log2 < 5'(LEAD_SF_LOG2)) ?
        DATA_SYMBOLS_W'((1 << (LEAD_SF_LOG2 - 32'(sf_log2))) - 1) : '0;
    early = (sf_log2 < 5'(EARLY_SF_LOG2)) ? DATA_SYMBOLS_W'(EARLY_SYMBOLS) : '0;
    width = (i_sf >> 1 < SF_W'(W)) ? WIDTH_W'(i_sf >> 1) : WIDTH_W'(W);
  end

  // Below SF 48 the candidates span half a symbol, and the windows then shrink
  // so that more of them fit in the RAM
  always_ff @(posedge i_clk) begin
    last_chip_r <= i_sf - 1'b1;
    second_last_r <= i_sf - SF_W'(2);
    window_chip_r <= i_sf - SF_W'(width);
    frame_chip_r <= i_sf >> 2;
    arm_limit_r <= i_sf - (i_sf >> 2);
    frame_symbol_r <= SYM_INDEX_W'(last_symbol - lead - 1'b1);
    o_hold_symbols <= SYM_INDEX_W'(lead) + SYM_INDEX_W'(3);
    early_symbol_r <= SYM_INDEX_W'(early);
    enabled_r <= i_data_symbols != '0 && last_symbol >= lead + DATA_SYMBOLS_W'(2);
    early_on_r <= early != '0 && last_symbol >= lead + (early << 1) + 1'b1;
    width_r <= width;
    chips_r <= POS_W'(width) << 1;
    layout_r <= (width <= WIDTH_W'(8)) ? 2'd0 : (width <= WIDTH_W'(16)) ? 2'd1 : 2'd2;
    slot_mask_r <= (width <= WIDTH_W'(8)) ? 4'hf : (width <= WIDTH_W'(16)) ? 4'h7 : 4'h3;
    for (int k = 0; k < ENTRIES; k++) last_entry_r[k] <= k == 2 * int'(width);
  end

  // Place a pair of chips of a slot in the RAM
  function automatic logic [ADDR_W-1:0] pair_address(logic [1:0] layout, logic [SLOT_W-1:0] slot,
                                                     logic [PAIR_W-1:0] pair);
    case (layout)
      2'd0: return {slot[3:0], pair[2:0]};
      2'd1: return {slot[2:0], pair[3:0]};
      default: return {slot[1:0], pair[4:0]};
    endcase
  endfunction

  // Shared state of the fingers
  logic [FINGER_W-1:0] reference_r;
  logic [FINGER_W-1:0] reference;
  logic started;
  logic done_r;
  logic sent_r;
  logic early_r;
  logic early_sent_r;
  logic [SLOT_W-1:0] input_slot;
  logic [SLOT_W-1:0] head_slot;
  logic [FINGERS-1:0] ram_re;
  logic [ADDR_W-1:0] ram_raddr;
  // Chips taken per finger, for the testbench dump
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FINGERS-1:0] follow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FINGERS-1:0] waiting;
  logic [FINGERS-1:0] armed;
  logic [FINGERS-1:0] finger_open;
  logic [FINGERS-1:0] frame_hit;
  logic [FINGERS-1:0] early_hit;
  logic [FINGERS-1:0] ready;
  logic [FINGERS-1:0][SLOT_W-1:0] finger_slot;
  steps_t [FINGERS-1:0] seen;
  index_t [FINGERS-1:0] head_tag;
  steps_t [FINGERS-1:0] head_steps;
  dir_t [FINGERS-1:0] head_re;
  dir_t [FINGERS-1:0] head_im;
  scale_t [FINGERS-1:0] head_scale;
  // The top 16 bits of a word are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FINGERS-1:0][RAM_W-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FINGERS-1:0] dir_valid;
  logic [FINGERS-1:0][SLOT_W-1:0] dir_slot;
  dir_t [FINGERS-1:0] dir_re;
  dir_t [FINGERS-1:0] dir_im;
  scale_t [FINGERS-1:0] dir_scale;
  logic [FINGERS-1:0] known;
  scale_t [FINGERS-1:0] scale;

  // Reference finger, the main finger at uw_found
  assign started   = |waiting;
  assign reference = started ? reference_r : i_main_finger;

  always_ff @(posedge i_clk) begin
    if (i_uw_found && enabled_r && !started) reference_r <= i_main_finger;
  end

  for (genvar f = 0; f < FINGERS; f++) begin : g_finger
    logic is_reference;
    logic dropped_r;
    logic chip_valid;
    sample_t chip;
    logic [SF_W-1:0] chip_in_sym;
    index_t sym_index;

    // Take the chips of a finger in lock. A finger other than the reference
    // that unlocks is dropped for the rest of the burst, because the steps
    // it misses would shift its later windows.
    assign is_reference = reference == FINGER_W'(f);
    assign chip_valid = i_chip_valid[f] && !dropped_r && (i_locked[f] || is_reference);
    assign chip = i_chip[f];
    assign chip_in_sym = i_chip_in_sym[f];
    assign sym_index = i_sym_index[f];
    assign follow[f] = chip_valid;

    // Follow the chip flags, preparing the next two positions
    logic have_previous_r;
    logic [SF_W-1:0] previous_chip_r;
    index_t previous_index_r;
    logic [SF_W-1:0] next_chip_r;
    index_t next_index_r;
    logic [SF_W-1:0] after_chip_r;
    index_t after_index_r;
    logic is_next;
    logic is_repeat;
    logic is_after;

    assign is_next   = chip_in_sym == next_chip_r && sym_index == next_index_r;
    assign is_repeat = chip_in_sym == previous_chip_r && sym_index == previous_index_r;
    assign is_after  = chip_in_sym == after_chip_r && sym_index == after_index_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) have_previous_r <= 1'b0;
      else if (chip_valid) have_previous_r <= 1'b1;
      if (chip_valid) begin
        previous_chip_r  <= chip_in_sym;
        previous_index_r <= sym_index;
        if (chip_in_sym == last_chip_r) begin
          next_chip_r   <= '0;
          next_index_r  <= sym_index + 1'b1;
          after_chip_r  <= SF_W'(1);
          after_index_r <= sym_index + 1'b1;
        end else if (chip_in_sym == second_last_r) begin
          next_chip_r   <= chip_in_sym + 1'b1;
          next_index_r  <= sym_index;
          after_chip_r  <= '0;
          after_index_r <= sym_index + 1'b1;
        end else begin
          next_chip_r   <= chip_in_sym + 1'b1;
          next_index_r  <= sym_index;
          after_chip_r  <= chip_in_sym + SF_W'(2);
          after_index_r <= sym_index;
        end
      end
    end

    // Arm on the first break after uw_found, the first chip of the new frame
    logic   waiting_r;
    logic   armed_r;
    logic   arm_now;
    logic   take;
    logic   jump;
    logic   moved;
    steps_t seen_r;
    steps_t seen_nxt;

    // Count the steps until the move is sent, take chips only up to the frame point
    logic   track;

    assign arm_now = waiting_r && !armed_r && chip_valid && have_previous_r && !is_next;
    assign track = chip_valid && armed_r && !sent_r;
    assign take = chip_valid && ((armed_r && !done_r) || arm_now);
    assign moved = arm_now || !is_next;
    assign jump = arm_now || (!is_next && !is_repeat && !is_after);

    always_comb begin
      seen_nxt = seen_r;
      if (armed_r && is_repeat) seen_nxt = seen_r + 1'b1;
      else if (armed_r && is_after) seen_nxt = seen_r - 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        waiting_r <= 1'b0;
        armed_r <= 1'b0;
        seen_r <= '0;
      end else begin
        if (i_uw_found && enabled_r && !started && (i_locked[f] || i_main_finger == FINGER_W'(f)))
          waiting_r <= 1'b1;
        if (arm_now) armed_r <= 1'b1;
        if (track) seen_r <= seen_nxt;
      end
    end

    // Integrate each symbol for its direction
    logic signed [ACC_W-1:0] sum_re_r;
    logic signed [ACC_W-1:0] sum_im_r;
    logic whole_r;
    logic boundary;
    logic skipped_start;

    // A step one chip earlier on the last chip of a symbol skips the next start
    // chip, so that symbol also starts on its chip 1. Its direction would
    // otherwise span two symbols.
    assign skipped_start = armed_r && is_after && chip_in_sym == SF_W'(1);
    assign boundary = take && (chip_in_sym == '0 || skipped_start);

    // The symbol in which the bank arms gives a direction from the arm chip on
    // when at least a quarter of it remains. The alignment lands late in data
    // symbol 0, and this keeps the boundary of data symbol 1.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        whole_r <= 1'b0;
      end else if (take) begin
        if (boundary) whole_r <= 1'b1;
        else if (arm_now) whole_r <= chip_in_sym <= arm_limit_r;
        else if (jump) whole_r <= 1'b0;
      end
      if (take) begin
        sum_re_r <= ((boundary || arm_now) ? '0 : sum_re_r) + ACC_W'(chip.re);
        sum_im_r <= ((boundary || arm_now) ? '0 : sum_im_r) + ACC_W'(chip.im);
      end
    end

    // Windows around the boundaries, one slot per symbol index mod 4
    index_t slot_tag_r[SLOTS];
    logic [POS_W-1:0] slot_count_r[SLOTS];
    logic [SLOTS-1:0] slot_broken_r;
    logic [SLOTS-1:0] slot_dir_ok_r;
    steps_t slot_steps_r[SLOTS];
    dir_t slot_dir_re_r[SLOTS];
    dir_t slot_dir_im_r[SLOTS];
    scale_t slot_scale_r[SLOTS];
    logic in_tail;
    logic in_head;
    logic opening;
    index_t chip_tag;
    logic [POS_W-1:0] chip_pos;
    logic chip_write;
    logic [SLOTS-1:0] filling;
    logic [SLOT_W-1:0] chip_slot;

    assign in_tail = chip_in_sym >= window_chip_r;
    assign in_head = chip_in_sym < SF_W'(width_r);
    assign opening = take && chip_in_sym == window_chip_r;
    assign chip_tag = in_tail ? sym_index + 1'b1 : sym_index;
    assign chip_slot = chip_tag[SLOT_W-1:0] & slot_mask_r;
    assign chip_pos = in_tail ? POS_W'(chip_in_sym - window_chip_r) :
        POS_W'(SF_W'(width_r) + chip_in_sym);

    for (genvar s = 0; s < SLOTS; s++) begin : g_filling
      assign filling[s] = slot_count_r[s] != '0 && slot_count_r[s] != chips_r;
    end

    assign chip_write = take && (in_tail || in_head) && (opening || (slot_tag_r[chip_slot] == chip_tag &&
        !slot_broken_r[chip_slot] && !(moved && filling[chip_slot])));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        for (int s = 0; s < SLOTS; s++) begin
          slot_count_r[s] <= '0;
          slot_tag_r[s]   <= '1;
        end
        slot_broken_r <= '1;
      end else if (take) begin
        // Drop a window that sees a step or a jump before its last chip
        for (int s = 0; s < SLOTS; s++) begin
          if (moved && filling[s]) slot_broken_r[s] <= 1'b1;
        end
        if (opening) begin
          slot_tag_r[chip_slot] <= chip_tag;
          slot_count_r[chip_slot] <= POS_W'(1);
          slot_broken_r[chip_slot] <= 1'b0;
          slot_steps_r[chip_slot] <= seen_nxt;
        end else if (chip_write) begin
          slot_count_r[chip_slot] <= slot_count_r[chip_slot] + 1'b1;
        end
      end
    end

    // Store the chips in pairs, the even chip held until its partner comes
    sample_t even_chip_r;
    logic ram_we;
    logic [ADDR_W-1:0] ram_waddr;
    logic [RAM_W-1:0] ram_wdata;

    always_ff @(posedge i_clk) begin
      if (chip_write && !chip_pos[0]) even_chip_r <= chip;
    end

    assign ram_we = chip_write && chip_pos[0];
    assign ram_waddr = pair_address(layout_r, chip_slot, PAIR_W'(chip_pos >> 1));
    assign ram_wdata = RAM_W'({chip, even_chip_r});

    snf_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(RAM_W)
    ) u_chips (
        .i_clk  (i_clk),
        .i_we   (ram_we),
        .i_waddr(ram_waddr),
        .i_wdata(ram_wdata),
        .i_wmask('1),
        .i_re   (ram_re[f]),
        .i_raddr(ram_raddr),
        .o_rdata(ram_rdata[f])
    );

    // Direction of the symbol that ends at a boundary. A slot not opened since the clear holds
    // the reset tag, which equals the last symbol index, so its count is checked too.
    logic [SLOT_W-1:0] symbol_slot;

    assign symbol_slot = sym_index[SLOT_W-1:0] & slot_mask_r;

    snf_symbol_bank_dir #(
        .ACC_W (ACC_W),
        .SLOT_W(SLOT_W),
        .DIR_W (DIR_W)
    ) u_dir (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_shift(i_shift),
        .i_afc_phase(i_afc_phase),
        .i_valid(boundary && whole_r && !jump && slot_count_r[symbol_slot] != '0 &&
                 slot_tag_r[symbol_slot] == sym_index),
        .i_slot(symbol_slot),
        .i_sum_re(sum_re_r),
        .i_sum_im(sum_im_r),
        .o_valid(dir_valid[f]),
        .o_slot(dir_slot[f]),
        .o_re(dir_re[f]),
        .o_im(dir_im[f]),
        .o_shift(dir_scale[f])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        slot_dir_ok_r <= '0;
      end else begin
        if (opening) slot_dir_ok_r[chip_slot] <= 1'b0;
        if (dir_valid[f]) slot_dir_ok_r[dir_slot[f]] <= 1'b1;
      end
      if (dir_valid[f]) begin
        slot_dir_re_r[dir_slot[f]] <= dir_re[f];
        slot_dir_im_r[dir_slot[f]] <= dir_im[f];
        slot_scale_r[dir_slot[f]]  <= dir_scale[f];
      end
    end

    // Window and direction of the decision, checked before this cycle's chip
    logic   ready_r;
    logic   known_r;
    scale_t scale_r;

    always_ff @(posedge i_clk) begin
      ready_r <= slot_tag_r[input_slot] == i_decide_index && !slot_broken_r[input_slot] &&
          slot_count_r[input_slot] == chips_r && slot_dir_ok_r[input_slot];
      known_r <= slot_tag_r[input_slot] == i_decide_index && slot_dir_ok_r[input_slot];
      scale_r <= slot_scale_r[input_slot];
    end

    // Drop a finger other than the reference that unlocks
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) dropped_r <= 1'b0;
      else if ((waiting_r || armed_r) && !is_reference && !i_locked[f]) dropped_r <= 1'b1;
    end

    assign ready[f] = ready_r;
    assign known[f] = known_r;
    assign scale[f] = scale_r;
    assign waiting[f] = waiting_r;
    assign armed[f] = armed_r;
    assign finger_open[f] = opening;
    assign finger_slot[f] = chip_slot;
    assign seen[f] = seen_r;
    assign frame_hit[f] = take && sym_index == frame_symbol_r && chip_in_sym >= frame_chip_r;
    assign early_hit[f] = take && sym_index == early_symbol_r && chip_in_sym >= frame_chip_r;
    assign head_tag[f] = slot_tag_r[head_slot];
    assign head_steps[f] = slot_steps_r[head_slot];
    assign head_re[f] = slot_dir_re_r[head_slot];
    assign head_im[f] = slot_dir_im_r[head_slot];
    assign head_scale[f] = slot_scale_r[head_slot];
  end

  // Take the change of each data decision, turn 0 being none. While a pass
  // is queued or running only the reference's window is taken, so that the
  // passes keep up with the chips at small SF.
  logic [FINGERS-1:0] push_fingers;
  logic decide_valid_r;
  index_t decide_index_r;
  logic [ANGLE_W-1:0] decide_phi_r;
  logic [1:0] decide_turn;
  logic decide_change;
  logic [SLOT_W-1:0] decide_slot;
  logic decide_ready;
  logic queue_full;
  logic push;

  // Hold the decisions from the early point until its move is decided, so
  // that the passes drain at SF 4, where a change can come every symbol
  logic early_wait;

  assign early_wait = early_r && !early_sent_r;

  // Check the window in the cycle of the decision, before this cycle's chip
  assign input_slot = i_decide_index[SLOT_W-1:0] & slot_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) decide_valid_r <= 1'b0;
    else decide_valid_r <= i_decide_valid && armed[reference] && !done_r && !early_wait;
    decide_index_r <= i_decide_index;
    decide_phi_r   <= ANGLE_W'(i_decide_phase - i_afc_phase);
  end

  always_comb begin
    if (i_dqpsk) decide_turn = 2'((decide_phi_r + ANGLE_W'(512)) >> 10);
    else decide_turn = {1'((decide_phi_r + ANGLE_W'(1024)) >> 11), 1'b0};
  end

  assign decide_change = i_dqpsk ? decide_turn != 2'd0 : decide_turn == 2'd2;
  assign decide_slot   = decide_index_r[SLOT_W-1:0] & slot_mask_r;
  assign decide_ready  = decide_valid_r && decide_change && push_fingers != '0;

  // Queue the decisions in order, each with the fingers whose window is whole
  // and the reference's direction shift
  logic [SLOT_W-1:0] queue_slot_r[1<<QUEUE_W];
  logic [FINGERS-1:0] queue_fingers_r[1<<QUEUE_W];
  scale_t queue_scale_r[1<<QUEUE_W];
  index_t queue_index_r[1<<QUEUE_W];
  logic [1:0] queue_alt_r[1<<QUEUE_W];
  logic [QUEUE_W:0] queue_count_r;
  logic [QUEUE_W-1:0] queue_head_r;
  logic [QUEUE_W-1:0] queue_tail_r;
  logic pop;
  logic start;
  logic pass_on_r;
  logic overrun_r;
  logic overrun;

  assign queue_full = queue_count_r == (QUEUE_W + 1)'(1 << QUEUE_W) && !pop;
  assign push = decide_ready && !queue_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      queue_count_r <= '0;
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
    end else begin
      queue_count_r <= queue_count_r + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(pop);
      if (push) queue_tail_r <= queue_tail_r + 1'b1;
      if (pop) queue_head_r <= queue_head_r + 1'b1;
    end
    if (push) begin
      queue_slot_r[queue_tail_r] <= decide_slot;
      queue_index_r[queue_tail_r] <= decide_index_r;
      queue_alt_r[queue_tail_r]  <= (decide_turn == 2'd2) ? 2'd0 : (decide_turn == 2'd1) ? 2'd1 : 2'd2;
      queue_fingers_r[queue_tail_r] <= push_fingers;
      queue_scale_r[queue_tail_r] <= scale[reference];
    end
  end

  // Serve the fingers of the head decision one pass each, the lowest first
  logic [ FINGERS-1:0] served_r;
  logic [ FINGERS-1:0] remaining;
  logic [FINGER_W-1:0] start_finger;

  assign remaining = queue_fingers_r[queue_head_r] & ~served_r;

  always_comb begin
    start_finger = '0;
    for (int f = FINGERS - 1; f >= 0; f--) begin
      if (remaining[f]) start_finger = FINGER_W'(f);
    end
  end

  assign start = !pass_on_r && queue_count_r != '0;
  assign pop   = start && (remaining & ~(FINGERS'(1) << start_finger)) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || pop) served_r <= '0;
    else if (start) served_r[start_finger] <= 1'b1;
  end

  // A boundary without the reference's direction has no scale for the other
  // fingers, so it takes no pass at all
  assign head_slot = queue_slot_r[queue_head_r];
  assign push_fingers = !known[reference] ? '0 : (queue_count_r == '0 && !pass_on_r) ? ready :
      ready & (FINGERS'(1) << reference);

  // Pass stage 0: walk the curve index c, with the entry k = c + s of the
  // window's steps s. With s negative the curve starts at entry 0 rather than
  // at chip 0, which takes the same value off every entry it reaches and keeps
  // a pass at 2W + 1 cycles. A window more than 2W steps away only marks every
  // entry.
  typedef logic signed [CURVE_W:0] curve_t;

  logic pass_first_r;
  curve_t pass_c_r;
  curve_t pass_end_r;
  curve_t pass_steps_r;
  logic [SLOT_W-1:0] pass_slot_r;
  logic [FINGER_W-1:0] pass_finger_r;
  logic [1:0] pass_alt_r;
  dir_t pass_re_r;
  dir_t pass_im_r;
  scale_t pass_drop_r;
  scale_t start_scale;
  steps_t start_steps;
  steps_t steps_limit;
  curve_t limited_steps;
  logic pass_chip;
  logic pass_curve;
  logic pass_last;

  assign start_steps = head_steps[start_finger];
  assign start_scale = head_scale[start_finger];
  assign steps_limit = steps_t'(chips_r) + 1'b1;
  assign limited_steps = (start_steps > steps_limit) ? curve_t'(steps_limit) :
      (start_steps < -steps_limit) ? -curve_t'(steps_limit) : curve_t'(start_steps);
  assign pass_chip = pass_c_r >= 0 && pass_c_r < curve_t'(chips_r);
  assign pass_curve = pass_c_r >= 0 && pass_c_r <= curve_t'(chips_r);
  assign pass_last = pass_c_r == pass_end_r;
  for (genvar f = 0; f < FINGERS; f++) begin : g_read
    assign ram_re[f] = pass_on_r && pass_chip && !overrun_r && pass_finger_r == FINGER_W'(f);
  end
  assign ram_raddr = pair_address(layout_r, pass_slot_r, PAIR_W'(pass_c_r >>> 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || overrun_r) begin
      pass_on_r <= 1'b0;
    end else if (start && !overrun) begin
      pass_on_r <= 1'b1;
    end else if (pass_on_r && pass_last) begin
      pass_on_r <= 1'b0;
    end
    pass_first_r <= start;
    if (start) begin
      pass_c_r <= -limited_steps;
      pass_end_r <= curve_t'(chips_r) - limited_steps;
      pass_steps_r <= limited_steps;
      pass_slot_r <= head_slot;
      pass_finger_r <= start_finger;
      pass_alt_r <= queue_alt_r[queue_head_r];
      pass_re_r <= head_re[start_finger];
      pass_im_r <= head_im[start_finger];
      pass_drop_r <= (queue_scale_r[queue_head_r] > start_scale) ?
          queue_scale_r[queue_head_r] - start_scale : '0;
    end else if (pass_on_r) begin
      pass_c_r <= pass_c_r + 1'b1;
    end
  end

  // Put the direction of every finger on the reference's scale, so that each
  // curve is weighted by its path's amplitude. A finger far below the
  // reference ends at 0 rather than at -1.
  function automatic dir_t toward_zero(dir_t value, scale_t drop);
    dir_t bias;
    dir_t rounded;
    if (drop >= scale_t'(DIR_W)) return '0;
    bias = dir_t'((DIR_W + 1)'(1) << drop) - dir_t'(1);
    rounded = (value < 0) ? value + bias : value;
    return rounded >>> drop;
  endfunction

  // Stages 1 to 4 carry the flags of each step
  localparam int STAGES = 4;
  logic [STAGES:1] st_valid_r;
  logic [STAGES:1] st_first_r;
  logic [STAGES:1] st_last_r;
  logic [STAGES:1] st_curve_r;
  logic [STAGES:1] st_chip_r;
  logic st_odd_r;
  logic [FINGER_W-1:0] st_finger_r;
  logic [1:0] st_alt_r[STAGES:1];
  logic [KEY_W-1:0] st_key_r[STAGES:1];
  dir_t st_re_r;
  dir_t st_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) st_valid_r <= '0;
    else st_valid_r <= {st_valid_r[STAGES-1:1], pass_on_r};
    st_first_r <= {st_first_r[STAGES-1:1], pass_first_r};
    st_last_r <= {st_last_r[STAGES-1:1], pass_last};
    st_curve_r <= {st_curve_r[STAGES-1:1], pass_curve};
    st_chip_r <= {st_chip_r[STAGES-1:1], pass_chip};
    st_odd_r <= pass_c_r[0];
    st_finger_r <= pass_finger_r;
    st_alt_r[1] <= pass_alt_r;
    st_key_r[1] <= KEY_W'(pass_c_r + pass_steps_r);
    for (int k = 2; k <= STAGES; k++) begin
      st_alt_r[k] <= st_alt_r[k-1];
      st_key_r[k] <= st_key_r[k-1];
    end
    st_re_r <= toward_zero(pass_re_r, pass_drop_r);
    st_im_r <= toward_zero(pass_im_r, pass_drop_r);
  end

  // Stage 1 to 2: pick the chip of the pair and multiply by the conjugate
  // direction
  sample_t pair_chip;
  logic signed [SAMPLE_W+DIR_W-1:0] s2_rr_r;
  logic signed [SAMPLE_W+DIR_W-1:0] s2_ii_r;
  logic signed [SAMPLE_W+DIR_W-1:0] s2_ir_r;
  logic signed [SAMPLE_W+DIR_W-1:0] s2_ri_r;

  assign pair_chip = st_odd_r ? ram_rdata[st_finger_r][2*$bits(
      sample_t
  )-1:$bits(
      sample_t
  )] : ram_rdata[st_finger_r][$bits(
      sample_t
  )-1:0];

  always_ff @(posedge i_clk) begin
    s2_rr_r <= pair_chip.re * st_re_r;
    s2_ii_r <= pair_chip.im * st_im_r;
    s2_ir_r <= pair_chip.im * st_re_r;
    s2_ri_r <= pair_chip.re * st_im_r;
  end

  // Stage 3: real and imaginary parts
  logic signed [DOT_W-1:0] s3_a_r;
  logic signed [DOT_W-1:0] s3_b_r;

  always_ff @(posedge i_clk) begin
    s3_a_r <= DOT_W'(s2_rr_r) + DOT_W'(s2_ii_r);
    s3_b_r <= DOT_W'(s2_ir_r) - DOT_W'(s2_ri_r);
  end

  // Stage 4: term of the decided change, 180, +90 or -90 degrees
  logic signed [TERM_W-1:0] s4_term_r;

  always_ff @(posedge i_clk) begin
    case (st_alt_r[3])
      2'd0: s4_term_r <= TERM_W'(s3_a_r) <<< 1;
      2'd1: s4_term_r <= TERM_W'(s3_a_r) - TERM_W'(s3_b_r);
      default: s4_term_r <= TERM_W'(s3_a_r) + TERM_W'(s3_b_r);
    endcase
  end

  // Curve value before the chip of this step, then the chip's term
  sum_t curve_r;
  sum_t curve_value;

  assign curve_value = st_first_r[4] ? '0 : curve_r;

  always_ff @(posedge i_clk) begin
    if (st_valid_r[4]) curve_r <= curve_value + (st_chip_r[4] ? SUM_W'(s4_term_r) : '0);
  end

  // Add the curve into the head entry of the bank, which turns by one entry
  // per step over the 2W + 1 entries in use, so that a pass meets every entry
  // in order
  sum_t bank_r[ENTRIES];
  logic [ENTRIES-1:0] missed_r;
  logic halve_r;
  logic reach_r;
  logic bank_step;
  sum_t head_old;
  sum_t head_new;
  logic head_missed;
  logic head_reach;

  assign bank_step = st_valid_r[4];
  assign head_old = halve_r ? bank_r[0] >>> 1 : bank_r[0];
  assign head_new = head_old + (st_curve_r[4] ? curve_value : '0);
  assign head_missed = !st_curve_r[4] || missed_r[0];
  assign head_reach = head_new[SUM_W-1] != head_new[SUM_W-2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int k = 0; k < ENTRIES; k++) bank_r[k] <= '0;
      missed_r <= '0;
      halve_r  <= 1'b0;
      reach_r  <= 1'b0;
    end else if (bank_step) begin
      for (int k = 0; k < ENTRIES - 1; k++) begin
        bank_r[k]   <= last_entry_r[k] ? head_new : bank_r[k+1];
        missed_r[k] <= last_entry_r[k] ? head_missed : missed_r[k+1];
      end
      bank_r[ENTRIES-1]   <= head_new;
      missed_r[ENTRIES-1] <= head_missed;
      if (st_last_r[4]) begin
        halve_r <= reach_r || head_reach;
        reach_r <= 1'b0;
      end else begin
        reach_r <= reach_r || head_reach;
      end
    end
  end

  // Stage 5: best entry that saw every transition, the lowest on a tie
  logic best_on_r;
  logic best_last_r;
  logic [KEY_W-1:0] best_key_r;
  sum_t best_new_r;
  logic best_missed_r;
  sum_t best_r;
  logic best_any_r;
  logic [KEY_W-1:0] best_at_r;
  logic best_first;
  logic best_take;
  logic result_any_r;
  logic [KEY_W-1:0] result_at_r;

  assign best_first = best_key_r == '0;
  assign best_take  = !best_missed_r && (best_first || !best_any_r || best_new_r > best_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      best_on_r <= 1'b0;
      result_any_r <= 1'b0;
    end else begin
      best_on_r <= bank_step;
      if (best_on_r && best_last_r) begin
        result_any_r <= best_take || (best_any_r && !best_first);
        result_at_r  <= best_take ? best_key_r : best_at_r;
      end
    end
    best_last_r <= st_last_r[4];
    best_key_r <= st_key_r[4];
    best_new_r <= head_new;
    best_missed_r <= head_missed;
    if (best_on_r) begin
      best_any_r <= best_take || (best_any_r && !best_first);
      if (best_take) begin
        best_r <= best_new_r;
        best_at_r <= best_key_r;
      end
    end
  end

  // Send the frame move once the passes of the decisions before the frame
  // point are done. Wait until the latest timing step has reached the chips,
  // because the move is counted from the steps seen in the chip flags. A step
  // due in the next cycle would meet the move, so it goes first and is
  // counted.
  localparam int QUIET = 64;
  localparam int QUIET_W = $clog2(QUIET + 1);

  logic [QUIET_W-1:0] quiet_r;
  logic busy;
  logic frame_ready;
  logic early_ready;
  steps_t move;
  steps_t early_move;

  // Give up the burst when the passes fall behind the chips, which takes
  // chips faster than one every two cycles at SF 4. A full queue, a window
  // reopened before its pass, or one reopened during its pass, ends the sums.
  logic [FINGERS-1:0] reopened;

  for (genvar f = 0; f < FINGERS; f++) begin : g_reopened
    assign reopened[f] = finger_open[f] &&
        ((start && start_finger == FINGER_W'(f) && finger_slot[f] == head_slot) ||
         (pass_on_r && pass_finger_r == FINGER_W'(f) && finger_slot[f] == pass_slot_r));
  end

  assign overrun = (decide_ready && queue_full) ||
      (start && head_tag[start_finger] != queue_index_r[queue_head_r]) || reopened != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) overrun_r <= 1'b0;
    else if (overrun) overrun_r <= 1'b1;
  end

  assign busy = queue_count_r != '0 || pass_on_r || (|st_valid_r) || best_on_r;
  assign move = steps_t'(result_at_r) - steps_t'(width_r) - seen[reference];
  assign frame_ready = done_r && !busy && result_any_r && !overrun_r &&
      quiet_r == QUIET_W'(QUIET) && !i_step_valid && !i_step_due;

  // Below SF 16 a frame a chip off cuts the lock statistic of the symbol
  // dumps, and the lock can run down long before the frame point. The early
  // move is kept to one chip, which the flags show as a step, so the sums
  // and the steps seen stay valid for the frame point.
  assign early_move = (move > 0) ? steps_t'(1) : (move < 0) ? -steps_t'(1) : '0;
  assign early_ready = early_r && !early_sent_r && !done_r && !busy && !decide_valid_r &&
      result_any_r && !overrun_r && quiet_r == QUIET_W'(QUIET) && !i_step_valid && !i_step_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      done_r <= 1'b0;
      quiet_r <= '0;
      sent_r <= 1'b0;
      early_r <= 1'b0;
      early_sent_r <= 1'b0;
      o_command_valid <= 1'b0;
      o_decided <= 1'b0;
    end else begin
      if (frame_hit[reference]) done_r <= 1'b1;
      if (early_hit[reference] && early_on_r) early_r <= 1'b1;
      if (i_step_valid || (early_ready && early_move != '0)) quiet_r <= '0;
      else if (quiet_r != QUIET_W'(QUIET)) quiet_r <= quiet_r + 1'b1;
      o_command_valid <= 1'b0;
      o_decided <= 1'b0;

      // Move at the early point only when the best candidate is off the frame
      if (early_ready) begin
        early_sent_r <= 1'b1;
        o_command_valid <= early_move != '0;
        o_decided <= early_move != '0;
      end
      if (frame_ready && !sent_r) begin
        sent_r <= 1'b1;
        o_command_valid <= move != '0;
        o_decided <= 1'b1;
      end
    end
    o_command_delta <= (SF_W + 1)'(done_r ? move : early_move);
  end

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      push |-> queue_count_r != (QUEUE_W + 1)'(1 << QUEUE_W) || pop)
  else $error("snf_symbol_bank: pass queue full");

  a_start_finger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      start |-> remaining[start_finger])
  else $error("snf_symbol_bank: pass of a finger the head decision does not hold");

  a_reference_pushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      push && (queue_count_r != '0 || pass_on_r) |-> push_fingers == (FINGERS'(1) << reference))
  else $error("snf_symbol_bank: another finger queued behind a pass");

  a_reference_unscaled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      start && !overrun && start_finger == reference |=> pass_drop_r == '0)
  else $error("snf_symbol_bank: reference direction taken off its own scale");

  a_no_move_after_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      overrun_r |-> !o_command_valid)
  else $error("snf_symbol_bank: frame move after the passes fell behind");

  a_move_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_command_valid |-> o_decided)
  else $error("snf_symbol_bank: frame move without a decision");

  a_early_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_command_valid && !sent_r |-> o_command_delta == 1 || o_command_delta == -1)
  else $error("snf_symbol_bank: early move %0d of more than a chip", o_command_delta);

  a_move_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_command_valid |-> (o_command_delta < $signed(
      {1'b0, i_sf}
  )) && (o_command_delta > -$signed(
      {1'b0, i_sf}
  )))
  else $error("snf_symbol_bank: frame move %0d not below SF", o_command_delta);
`endif

endmodule
