// Sunfish-DSSS symbol unit

module snf_symbol
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Only the symbol fields of the configuration are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                             i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wiped_chip_t    [NUM_FINGERS-1:0] i_wiped,
    input finger_status_t [NUM_FINGERS-1:0] i_finger_status,
    input logic           [   FINGER_W-1:0] i_main_finger,
    input logic                             i_reacq,
    input timing_cmd_t                      i_timing_cmd,
    input logic signed    [    ANGLE_W-1:0] i_afc_phase,

    output hyp_decision_t  o_hyp,
    output data_decision_t o_data,
    output diff_phase_t    o_diff,
    output sym_phase_cmd_t o_sym_phase,
    output logic           o_locked
);

  localparam int ACC_W = SAMPLE_W + SF_W;
  localparam int TAU_W = 16;
  localparam int RECIP_W = 16;
  localparam int GUARD_CYCLES = 32;
  localparam int GUARD_W = $clog2(GUARD_CYCLES + 1);

  typedef enum logic [1:0] {
    ST_IDLE   = 2'd0,
    ST_SEARCH = 2'd1,
    ST_ALIGN  = 2'd2,
    ST_LOCKED = 2'd3
  } state_e;

  typedef logic [SYM_INDEX_W-1:0] index_t;

  // What travels with a vector through the CORDIC
  typedef struct packed {
    logic                    epoch;
    logic                    data;
    logic [HYP_W-1:0]        hyp;
    index_t                  index;
    logic                    erasure;
    logic [NUM_FINGERS-1:0]  fingers;
    logic                    own;
    logic                    tau_ok;
    logic signed [TAU_W-1:0] tau;
    logic [RECIP_W-1:0]      tau_recip;
  } tag_t;

  function automatic logic ahead(index_t a, index_t b);
    index_t difference;
    difference = a - b;
    return difference != '0 && !difference[SYM_INDEX_W-1];
  endfunction

  // Scaling derived from SF
  logic [4:0] sf_log2_r;
  logic signed [5:0] shift_r;
  logic odd_r;
  logic [4:0] sf_floor_log2;
  logic sf_power_of_two;
  logic [4:0] sf_ceil_log2;

  always_comb begin
    sf_floor_log2 = '0;
    for (int b = 0; b < SF_W; b++) begin
      if (i_cfg.sf[b]) sf_floor_log2 = 5'(b);
    end
    sf_power_of_two = (i_cfg.sf & (i_cfg.sf - 1'b1)) == '0;
    sf_ceil_log2 = sf_floor_log2 + (sf_power_of_two ? 5'd0 : 5'd1);
  end

  // Check the fingers' frames only where a path in the search windows can lie more
  // than P/2 chips from the main finger, with 2 chips of margin on the measured delay.
  logic agree_enable_r;
  logic [7:0] window_max;
  logic [7:0] fold_limit;

  assign window_max = 8'(i_cfg.path_window > i_cfg.reacq_window ? i_cfg.path_window :
                                                                   i_cfg.reacq_window);
  assign fold_limit = (window_max + 8'd2) << 1;

  always_ff @(posedge i_clk) begin
    agree_enable_r <= i_cfg.code_period <= CODE_PHASE_W'(fold_limit);
  end

  always_ff @(posedge i_clk) begin
    sf_log2_r <= sf_floor_log2;
    shift_r <= $signed({1'b0, sf_ceil_log2}) - 6'sd4;
    odd_r <= i_cfg.sf[0];
  end

  // Burst state
  state_e state_r;
  logic   burst_start;
  logic   burst_end;
  logic   clear;

  assign burst_start = i_timing_cmd.burst_start;
  assign burst_end = i_timing_cmd.burst_end && !burst_start;
  assign clear = burst_start || burst_end;

  // Tell results of an earlier burst from those of the current one
  logic epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) epoch_r <= 1'b0;
    else if (clear) epoch_r <= !epoch_r;
  end

  // Main finger chips
  logic main_valid_r;
  sample_t main_chip_r;
  logic [SF_W-1:0] main_chip_in_sym_r;
  index_t main_sym_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) main_valid_r <= 1'b0;
    else main_valid_r <= i_wiped[i_main_finger].valid;
    main_chip_r <= i_wiped[i_main_finger].chip;
    main_chip_in_sym_r <= i_wiped[i_main_finger].chip_in_sym;
    main_sym_index_r <= i_wiped[i_main_finger].sym_index;
  end

  // Chips of every finger for the boundary bank, a cycle late as the main
  // finger's
  logic [NUM_FINGERS-1:0] bank_chip_valid_r;
  sample_t [NUM_FINGERS-1:0] bank_chip_r;
  logic [NUM_FINGERS-1:0][SF_W-1:0] bank_chip_in_sym_r;
  index_t [NUM_FINGERS-1:0] bank_sym_index_r;
  logic [NUM_FINGERS-1:0] bank_locked_r;
  logic [NUM_FINGERS-1:0] bank_active_r;
  logic [FINGER_W-1:0] bank_main_r;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FINGERS; f++) begin
      if (!i_rst_n) bank_chip_valid_r[f] <= 1'b0;
      else bank_chip_valid_r[f] <= i_wiped[f].valid;
      bank_chip_r[f] <= i_wiped[f].chip;
      bank_chip_in_sym_r[f] <= i_wiped[f].chip_in_sym;
      bank_sym_index_r[f] <= i_wiped[f].sym_index;
      bank_locked_r[f] <= i_finger_status[f].active && i_finger_status[f].locked;
      bank_active_r[f] <= i_finger_status[f].active;
    end
    bank_main_r <= i_main_finger;
  end

  // Copy the main finger for the hypotheses and product buffers
  // The keep stops Yosys merging the copy with equal registers here and in
  // other units. The read decision of the product buffer cannot wait for the
  // buffer tree of such a shared flop.
  logic [FINGER_W-1:0] hyp_main_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    hyp_main_r <= i_main_finger;
  end

  // Hypotheses
  logic hyp_request_valid;
  logic [HYP_W-1:0] hyp_request_hyp;
  index_t hyp_request_index;
  logic signed [CORDIC_W-1:0] hyp_request_re;
  logic signed [CORDIC_W-1:0] hyp_request_im;
  logic hyp_request_own;
  logic command_valid;
  logic signed [SF_W:0] command_delta;
  logic signed [SYM_INDEX_W-1:0] command_offset;
  index_t first_index;
  logic item_valid;
  logic item_lost;
  logic signed [CORDIC_W-1:0] item_re;
  logic signed [CORDIC_W-1:0] item_im;
  logic [NUM_FINGERS-1:0] item_fingers;
  logic item_take;
  logic [1:0] hyp_turn;
  logic hyp_own;

  snf_symbol_hyp #(
      .ACC_W(ACC_W)
  ) u_hyp (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sf                (i_cfg.sf),
      .i_dqpsk             (i_cfg.dqpsk),
      .i_shift             (shift_r),
      .i_afc_phase         (i_afc_phase),
      .i_clear             (burst_end),
      .i_start             (burst_start),
      .i_chip_valid        (main_valid_r),
      .i_chip              (main_chip_r),
      .i_chip_in_sym       (main_chip_in_sym_r),
      .i_sym_index         (main_sym_index_r),
      .i_main_finger       (hyp_main_r),
      .i_finger_active     (bank_active_r),
      .i_finger_locked     (bank_locked_r),
      .i_finger_valid      (bank_chip_valid_r),
      .i_finger_chip       (bank_chip_r),
      .i_finger_chip_in_sym(bank_chip_in_sym_r),
      .i_finger_sym_index  (bank_sym_index_r),
      .i_uw_found          (i_timing_cmd.uw_found && state_r == ST_SEARCH && !clear),
      .i_uw_hyp            (i_timing_cmd.hyp),
      .i_data_start        (i_timing_cmd.data_start),
      .i_turn_valid        (o_hyp.valid && hyp_own),
      .i_turn_hyp          (o_hyp.hyp),
      .i_turn_tag          (o_hyp.sym_index[3:0]),
      .i_turn              (hyp_turn),
      .o_request_valid     (hyp_request_valid),
      .o_request_hyp       (hyp_request_hyp),
      .o_request_index     (hyp_request_index),
      .o_request_re        (hyp_request_re),
      .o_request_im        (hyp_request_im),
      .o_request_own       (hyp_request_own),
      .o_command_valid     (command_valid),
      .o_command_delta     (command_delta),
      .o_command_offset    (command_offset),
      .o_first_index       (first_index),
      .o_item_valid        (item_valid),
      .o_item_lost         (item_lost),
      .o_item_re           (item_re),
      .o_item_im           (item_im),
      .o_item_fingers      (item_fingers),
      .i_item_ready        (item_take),
      .i_item_stop         (state_r != ST_ALIGN)
  );

  // Start whole finger symbols only after the guard time. Chips already in a
  // finger pipeline when the command is sent still carry the old flags.
  logic [GUARD_W-1:0] guard_r;
  logic phase_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) guard_r <= '0;
    else if (command_valid) guard_r <= GUARD_W'(1);
    else if (guard_r != '0 && guard_r != GUARD_W'(GUARD_CYCLES)) guard_r <= guard_r + 1'b1;
  end

  assign phase_ok = guard_r == GUARD_W'(GUARD_CYCLES);

  // Per-finger integrators
  logic [NUM_FINGERS-1:0] active;
  logic [NUM_FINGERS-1:0] locked;
  logic [NUM_FINGERS-1:0] event_valid;
  index_t [NUM_FINGERS-1:0] event_index;
  logic [NUM_FINGERS-1:0] event_d_ok;
  logic [NUM_FINGERS-1:0] event_contrib;
  logic [NUM_FINGERS-1:0][CORDIC_W-1:0] event_re;
  logic [NUM_FINGERS-1:0][CORDIC_W-1:0] event_im;
  logic [NUM_FINGERS-1:0] event_t_ok;
  logic [NUM_FINGERS-1:0][2*CORDIC_W-1:0] event_error;
  logic [NUM_FINGERS-1:0][2*CORDIC_W-2:0] event_energy;
  logic [NUM_FINGERS-1:0][CORDIC_W-1:0] event_power;

  for (genvar f = 0; f < NUM_FINGERS; f++) begin : g_finger
    assign active[f] = i_finger_status[f].active;
    assign locked[f] = i_finger_status[f].locked;

    snf_symbol_finger #(
        .ACC_W(ACC_W)
    ) u_finger (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_shift        (shift_r),
        .i_odd          (odd_r),
        .i_clear        (clear),
        .i_phase_ok     (phase_ok),
        .i_chip_valid   (i_wiped[f].valid),
        .i_chip         (i_wiped[f].chip),
        .i_sym_start    (i_wiped[f].sym_start),
        .i_sym_mid      (i_wiped[f].sym_mid),
        .i_sym_index    (i_wiped[f].sym_index),
        .i_active       (i_finger_status[f].active),
        .i_locked       (i_finger_status[f].locked),
        .o_event_valid  (event_valid[f]),
        .o_event_index  (event_index[f]),
        .o_event_d_ok   (event_d_ok[f]),
        .o_event_contrib(event_contrib[f]),
        .o_event_re     (event_re[f]),
        .o_event_im     (event_im[f]),
        .o_event_t_ok   (event_t_ok[f]),
        .o_event_error  (event_error[f]),
        .o_event_energy (event_energy[f]),
        .o_event_power  (event_power[f])
    );
  end

  // Deskew and combining
  index_t next_index_r;
  logic emit;
  index_t floor_index;
  index_t high_index;
  logic main_valid;
  index_t main_index;
  logic head_valid;
  logic head_ready;
  index_t head_index;
  logic [NUM_FINGERS-1:0] head_fingers;
  logic signed [CORDIC_W-1:0] head_re;
  logic signed [CORDIC_W-1:0] head_im;
  logic head_tau_ok;
  logic signed [TAU_W-1:0] head_tau;
  logic [RECIP_W-1:0] head_recip;
  logic head_pop;

  assign emit = state_r == ST_LOCKED;

  snf_symbol_deskew #(
      .TAU_W  (TAU_W),
      .RECIP_W(RECIP_W)
  ) u_deskew (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear),
      .i_agree_enable (agree_enable_r),
      .i_stl_shift    (i_cfg.stl_shift),
      .i_sf_log2      (sf_log2_r),
      .i_load         (command_valid),
      .i_first_index  (first_index),
      .i_event_valid  (event_valid),
      .i_event_index  (event_index),
      .i_event_d_ok   (event_d_ok),
      .i_event_contrib(event_contrib),
      .i_event_re     (event_re),
      .i_event_im     (event_im),
      .i_event_t_ok   (event_t_ok),
      .i_event_error  (event_error),
      .i_event_energy (event_energy),
      .i_event_power  (event_power),
      .i_active       (active),
      .i_locked       (locked),
      .i_main_finger  (i_main_finger),
      .i_next_index   (next_index_r),
      .i_emit         (emit),
      .o_floor_index  (floor_index),
      .o_high_index   (high_index),
      .o_main_valid   (main_valid),
      .o_main_index   (main_index),
      .o_head_valid   (head_valid),
      .o_head_ready   (head_ready),
      .o_head_index   (head_index),
      .o_head_fingers (head_fingers),
      .o_head_re      (head_re),
      .o_head_im      (head_im),
      .o_head_tau_ok  (head_tau_ok),
      .o_head_tau     (head_tau),
      .o_head_recip   (head_recip),
      .i_pop          (head_pop)
  );

  // Data symbol sequencer
  logic   handover_valid_r;
  index_t handover_index_r;
  index_t next_plus_one_r;
  logic   cordic_free;
  logic   issued_r;
  logic   from_hyp;
  logic   from_head;
  logic   head_ahead;
  logic   floor_ahead;
  logic   oldest_ahead;
  logic   erase;
  logic   issue;
  index_t next_index_nxt;

  // Issue data symbols at most every other cycle, the spacing the AFC needs
  assign cordic_free = !hyp_request_valid && !issued_r;
  assign from_hyp = state_r == ST_ALIGN && item_valid && cordic_free &&
      !(handover_valid_r && next_index_r == handover_index_r);
  assign item_take = from_hyp;
  assign from_head = emit && cordic_free && head_valid && head_ready && head_index == next_index_r;
  assign head_ahead = ahead(head_index, next_index_r);
  assign floor_ahead = ahead(floor_index, next_index_r);
  assign oldest_ahead = head_valid ? head_ahead : floor_ahead;
  assign erase = emit && cordic_free && oldest_ahead;
  assign head_pop = from_head;
  assign issue = from_hyp || from_head || erase;
  assign next_index_nxt = next_index_r + index_t'(issue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      state_r <= (i_rst_n && burst_start) ? ST_SEARCH : ST_IDLE;
      next_index_r <= '0;
      next_plus_one_r <= index_t'(1);
      handover_valid_r <= 1'b0;
      issued_r <= 1'b0;
    end else begin
      next_index_r <= next_index_nxt;
      issued_r <= issue;
      if (issue) next_plus_one_r <= next_plus_one_r + 1'b1;
      case (state_r)
        ST_SEARCH: if (i_timing_cmd.uw_found) state_r <= ST_ALIGN;
        ST_ALIGN: begin
          if (main_valid && !handover_valid_r) begin
            handover_valid_r <= 1'b1;
            if (issue)
              handover_index_r <= ahead(main_index, next_plus_one_r) ? main_index : next_plus_one_r;
            else handover_index_r <= ahead(main_index, next_index_r) ? main_index : next_index_r;
          end
          if (handover_valid_r && next_index_r == handover_index_r) state_r <= ST_LOCKED;
        end
        default:   ;
      endcase
    end
  end

  // Shared CORDIC, hypotheses first
  logic cordic_valid;
  logic signed [CORDIC_W-1:0] cordic_re;
  logic signed [CORDIC_W-1:0] cordic_im;
  tag_t cordic_tag;
  logic out_valid;
  logic [CORDIC_W-1:0] out_mag;
  logic [ANGLE_W-1:0] out_phase;
  tag_t out_tag;

  always_comb begin
    cordic_valid = hyp_request_valid || issue;
    cordic_re = '0;
    cordic_im = '0;
    cordic_tag = '{
        epoch: epoch_r,
        data: 1'b1,
        hyp: hyp_request_hyp,
        index: next_index_r,
        erasure: 1'b1,
        fingers: '0,
        own: 1'b0,
        tau_ok: 1'b0,
        tau: '0,
        tau_recip: '0
    };
    if (hyp_request_valid) begin
      cordic_re = hyp_request_re;
      cordic_im = hyp_request_im;
      cordic_tag.data = 1'b0;
      cordic_tag.index = hyp_request_index;
      cordic_tag.erasure = 1'b0;
      cordic_tag.own = hyp_request_own;
    end else if (from_head) begin
      cordic_re = head_re;
      cordic_im = head_im;
      cordic_tag.erasure = head_fingers == '0;
      cordic_tag.fingers = head_fingers;
      cordic_tag.tau_ok = head_tau_ok;
      cordic_tag.tau = head_tau;
      cordic_tag.tau_recip = head_recip;
    end else if (from_hyp && !item_lost) begin
      cordic_re = item_re;
      cordic_im = item_im;
      cordic_tag.erasure = item_fingers == '0;
      cordic_tag.fingers = item_fingers;
    end

    // Erase every data symbol of a reacquisition gap, since a finger can lock on noise there
    if (cordic_tag.data && i_reacq) begin
      cordic_tag.erasure = 1'b1;
      cordic_tag.fingers = '0;
    end
  end

  snf_cordic #(
      .TAG_W($bits(tag_t))
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cordic_valid),
      .i_re   (cordic_re),
      .i_im   (cordic_im),
      .i_tag  (cordic_tag),
      .o_valid(out_valid),
      .o_mag  (out_mag),
      .o_phase(out_phase),
      .o_tag  (out_tag)
  );

  // Decisions
  logic update_valid;
  index_t update_index;
  logic signed [TAU_W-1:0] update_tau;
  logic [CORDIC_W-1:0] update_mag;

  snf_symbol_decide #(
      .TAU_W  (TAU_W),
      .RECIP_W(RECIP_W)
  ) u_decide (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dqpsk       (i_cfg.dqpsk),
      .i_soft_shift  (i_cfg.soft_shift),
      .i_afc_phase   (i_afc_phase),
      .i_hyp_enable  (state_r == ST_SEARCH),
      .i_epoch       (epoch_r),
      .i_clear       (clear),
      .i_sf          (i_cfg.sf),
      .i_sf_log2     (sf_log2_r),
      .i_result_epoch(out_tag.epoch),
      .i_valid       (out_valid),
      .i_mag         (out_mag),
      .i_phase       (out_phase),
      .i_data        (out_tag.data),
      .i_hyp         (out_tag.hyp),
      .i_index       (out_tag.index),
      .i_erasure     (out_tag.erasure),
      .i_fingers     (out_tag.fingers),
      .i_own         (out_tag.own),
      .i_tau_ok      (out_tag.tau_ok),
      .i_tau         (out_tag.tau),
      .i_tau_recip   (out_tag.tau_recip),
      .o_hyp         (o_hyp),
      .o_hyp_turn    (hyp_turn),
      .o_hyp_own     (hyp_own),
      .o_data        (o_data),
      .o_diff        (o_diff),
      .o_update_valid(update_valid),
      .o_update_index(update_index),
      .o_update_tau  (update_tau),
      .o_update_mag  (update_mag)
  );

  // Timing loop
  logic   step_valid;
  logic   step_later;
  logic   step_due;
  logic   bank_valid;
  logic   bank_decided;
  index_t bank_hold_symbols;
  logic   loop_hold_r;
  index_t loop_hold_until_r;

  // Hold the loop from the bank's decision, moved or not, until the symbols
  // of the time stamp have passed. A second path inside the symbol can bias
  // the loop's sums by a chip, and a step after the frame point would carry
  // that bias into the stamp. The hold starts in the cycle of the decision,
  // because a step in the next cycle could reach the generators between the
  // same two chips as the move.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      loop_hold_r <= 1'b0;
    end else if (bank_decided) begin
      loop_hold_r <= 1'b1;
      loop_hold_until_r <= high_index + bank_hold_symbols;
    end else if (update_valid && !ahead(loop_hold_until_r, update_index)) begin
      loop_hold_r <= 1'b0;
    end
  end

  snf_symbol_timing #(
      .TAU_W(TAU_W)
  ) u_timing (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (state_r == ST_LOCKED && !clear && !loop_hold_r && !bank_decided),
      .i_stl_shift   (i_cfg.stl_shift),
      .i_stl_limit   (i_cfg.stl_limit),
      .i_update_valid(update_valid),
      .i_update_index(update_index),
      .i_update_tau  (update_tau),
      .i_update_mag  (update_mag),
      .i_high_index  (high_index),
      .o_step_valid  (step_valid),
      .o_step_later  (step_later),
      .o_step_due    (step_due)
  );

  // Boundary bank
  logic signed [SF_W:0] bank_delta;

  snf_symbol_bank #(
      .ACC_W(ACC_W)
  ) u_bank (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear),
      .i_sf           (i_cfg.sf),
      .i_dqpsk        (i_cfg.dqpsk),
      .i_shift        (shift_r),
      .i_data_symbols (i_cfg.data_symbols),
      .i_afc_phase    (i_afc_phase),
      .i_uw_found     (i_timing_cmd.uw_found && state_r == ST_SEARCH && !clear),
      .i_main_finger  (bank_main_r),
      .i_locked       (bank_locked_r),
      .i_chip_valid   (bank_chip_valid_r),
      .i_chip         (bank_chip_r),
      .i_chip_in_sym  (bank_chip_in_sym_r),
      .i_sym_index    (bank_sym_index_r),
      .i_decide_valid (o_diff.valid),
      .i_decide_index (o_data.sym_index),
      .i_decide_phase (o_diff.phase),
      .i_step_valid   (step_valid),
      .i_step_due     (step_due),
      .o_command_valid(bank_valid),
      .o_command_delta(bank_delta),
      .o_decided      (bank_decided),
      .o_hold_symbols (bank_hold_symbols)
  );

  // Symbol phase commands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sym_phase.valid <= 1'b0;
    end else begin
      o_sym_phase.valid <= command_valid || step_valid || bank_valid;
    end
    if (command_valid) begin
      o_sym_phase.delta <= command_delta;
      o_sym_phase.index_offset <= command_offset;
    end else if (bank_valid) begin
      o_sym_phase.delta <= bank_delta;
      o_sym_phase.index_offset <= '0;
    end else begin
      o_sym_phase.delta <= step_later ? (SF_W + 1)'(1) : -(SF_W + 1)'(1);
      o_sym_phase.index_offset <= '0;
    end
  end

  assign o_locked = state_r == ST_LOCKED;

`ifndef SYNTHESIS
  // Data symbols leave once each, in order
  index_t expected_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) expected_data_r <= '0;
    else if (o_data.valid) expected_data_r <= expected_data_r + 1'b1;
  end

  a_data_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data.valid |-> o_data.sym_index == expected_data_r)
  else $error("snf_symbol: data symbol %0d out, %0d expected", o_data.sym_index, expected_data_r);

  a_head_not_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (emit && head_valid) |-> !ahead(
      next_index_r, head_index
  ))
  else $error("snf_symbol: combined symbol %0d behind %0d", head_index, next_index_r);

  a_command_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(command_valid && step_valid))
  else $error("snf_symbol: acquisition command and timing step together");

  a_bank_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank_valid && (command_valid || step_valid)))
  else $error("snf_symbol: frame move with another symbol phase command");

  a_no_step_after_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_decided |=> !step_valid)
  else $error("snf_symbol: timing step in the cycle after the bank's decision");

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_hyp.valid, o_data.valid, o_diff.valid, o_sym_phase.valid, o_locked}
  ))
  else $error("snf_symbol: unknown output valid");

  a_sym_phase_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sym_phase.valid |-> !$isunknown(
      o_sym_phase
  ))
  else $error("snf_symbol: unknown symbol phase command");

  a_sym_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sym_phase.valid |-> (o_sym_phase.delta < $signed(
      {1'b0, i_cfg.sf}
  )) && (o_sym_phase.delta > -$signed(
      {1'b0, i_cfg.sf}
  )))
  else $error("snf_symbol: symbol phase step %0d not below SF", o_sym_phase.delta);
`endif

endmodule
