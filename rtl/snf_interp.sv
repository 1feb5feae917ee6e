// Timing NCOs and tap interpolators

module snf_interp
  import snf_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  sample_t                      i_sample,
    input  logic       [    INDEX_W-1:0] i_index,
    // Only the early-late offset and the nudge fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                         i_cfg,
    input  ctrl_t                        i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  nco_ctrl_t  [NUM_FINGERS-1:0] i_nco,
    output chip_taps_t [NUM_FINGERS-1:0] o_taps
);

  localparam int HIST = 8;
  localparam int TAPS = 3;
  localparam int TAP_EARLY = 0;
  localparam int TAP_PROMPT = 1;
  localparam int TAP_LATE = 2;
  localparam int MU_W = 5;
  localparam int SEL_W = 3;
  localparam int DELAY_W = 8;
  localparam int EVENTS = 4;
  localparam int FARROW_LATENCY = 11;
  localparam int SUM_W = PHASE_W + 2;
  localparam int NUDGE_W = 12;
  localparam int PIECE_MAX = 15;
  localparam int NUDGE_SHIFT = PHASE_W - FINE_W;
  localparam int EL_MAX = 32;
  localparam int STEP_LIMIT = (1 << (PHASE_W - 2)) - 1;
  localparam int ROOM_W = PHASE_W - 2;

  // Tap delays are counted in 1/32 sample back from the newest sample of
  // the history, which is three samples after the sample of the wrap.
  localparam int DELAY_BASE = 96;

  // Register the sample input
  logic                  in_valid_r;
  sample_t               in_sample_r;
  logic    [INDEX_W-1:0] in_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r  <= 1'b0;
      in_sample_r <= '0;
      in_index_r  <= '0;
    end else begin
      in_valid_r <= i_valid;
      if (i_valid) begin
        in_sample_r <= i_sample;
        in_index_r  <= i_index;
      end
    end
  end

  // Shift the shared history
  sample_t               hist_r      [  HIST];
  logic    [INDEX_W-1:0] hist_index_r[EVENTS];
  logic                  shifted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < HIST; k++) begin
        hist_r[k] <= '0;
      end
      for (int k = 0; k < EVENTS; k++) begin
        hist_index_r[k] <= '0;
      end
      shifted_r <= 1'b0;
    end else begin
      shifted_r <= in_valid_r;
      if (in_valid_r) begin
        hist_r[0]       <= in_sample_r;
        hist_index_r[0] <= in_index_r;
        for (int k = 1; k < HIST; k++) begin
          hist_r[k] <= hist_r[k-1];
        end
        for (int k = 1; k < EVENTS; k++) begin
          hist_index_r[k] <= hist_index_r[k-1];
        end
      end
    end
  end

  // Carry the index of the wrap sample, shared by every finger
  logic [INDEX_W-1:0] launch_index_r[FARROW_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < FARROW_LATENCY; s++) begin
        launch_index_r[s] <= '0;
      end
    end else begin
      launch_index_r[0] <= hist_index_r[EVENTS-1];
      for (int s = 1; s < FARROW_LATENCY; s++) begin
        launch_index_r[s] <= launch_index_r[s-1];
      end
    end
  end

  // Clamp the early-late offset
  logic [FINE_W-1:0] el_offset;

  assign el_offset = (i_cfg.el_offset > FINE_W'(EL_MAX)) ? FINE_W'(EL_MAX) : i_cfg.el_offset;

  // Run one timing NCO and three taps per finger
  for (genvar f = 0; f < NUM_FINGERS; f++) begin : g_finger
    logic                      waiting_r;
    logic                      running_r;
    logic        [INDEX_W-1:0] start_index_r;
    logic        [PHASE_W-1:0] start_phase_r;
    logic        [PHASE_W-1:0] freq_r;
    logic        [PHASE_W-1:0] phase_r;
    logic                      new_valid_r;
    logic signed [PHASE_W-1:0] new_step_r;
    logic        [ ROOM_W-1:0] new_room_r;
    logic                      hold_valid_r;
    logic signed [PHASE_W-1:0] hold_step_r;
    logic signed [NUDGE_W-1:0] nudge_left_r;
    logic                      slot_valid_r;
    logic signed [PHASE_W-1:0] slot_step_r;

    logic                      arm;
    logic                      stop;
    logic                      kill;
    logic                      live;
    logic                      nudge_hit;
    logic                      start_hit;
    logic                      advance;
    logic                      consume;
    logic signed [  SUM_W-1:0] step_ext;
    logic        [  SUM_W-1:0] sum;
    logic                      wrap;
    logic        [ FINE_W-1:0] sum_fine;
    logic signed [NUDGE_W-1:0] piece;
    logic                      load;

    assign arm       = i_nco[f].arm;
    assign stop      = i_nco[f].stop;
    assign kill      = arm | stop;
    assign live      = waiting_r | running_r;
    assign nudge_hit = i_ctrl.nudge_valid && (i_ctrl.nudge_finger == FINGER_W'(f));
    assign start_hit = in_valid_r && waiting_r && (in_index_r == start_index_r);
    assign advance   = in_valid_r && running_r;
    assign consume   = advance && slot_valid_r;

    // Advance the phase
    // The sum does not wait for the sample strobe, which fans out to every
    // finger. The strobe only enables the update, so the add starts at flops.
    // The slot register is 0 while the slot is empty, so no select on
    // slot_valid_r comes before the add.
    assign step_ext  = SUM_W'(slot_step_r);
    assign sum       = {2'b00, phase_r} + {2'b00, freq_r} + step_ext;
    assign wrap      = sum[PHASE_W];
    assign sum_fine  = sum[PHASE_W-1-:FINE_W];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        waiting_r     <= 1'b0;
        running_r     <= 1'b0;
        start_index_r <= '0;
        start_phase_r <= '0;
        freq_r        <= '0;
        phase_r       <= '0;
      end else if (arm) begin
        waiting_r     <= 1'b1;
        running_r     <= 1'b0;
        start_index_r <= i_nco[f].start_index;
        start_phase_r <= i_nco[f].start_phase;
        freq_r        <= i_nco[f].freq;
        phase_r       <= '0;
      end else if (stop) begin
        waiting_r <= 1'b0;
        running_r <= 1'b0;
      end else begin
        if (start_hit) begin
          waiting_r <= 1'b0;
          running_r <= 1'b1;
          phase_r   <= start_phase_r;
        end else if (advance) begin
          phase_r <= sum[PHASE_W-1:0];
        end
        if (i_nco[f].freq_valid) begin
          freq_r <= i_nco[f].freq;
        end
      end
    end

    // Split nudges into pieces of at most 15/64 chip
    assign piece = (nudge_left_r > NUDGE_W'(PIECE_MAX)) ? NUDGE_W'(PIECE_MAX) :
        (nudge_left_r < -NUDGE_W'(PIECE_MAX)) ? -NUDGE_W'(PIECE_MAX) : nudge_left_r;

    // Detect saturation of a merge from the operands
    // A new step is merged with the hold one cycle after it arrives, from
    // flops. Both are within STEP_LIMIT, so only operands of one sign can
    // saturate, and the compares below decide it without waiting for the sum.
    // Two negative operands saturate when hold[29:0] <= 2^30 - new[29:0],
    // which is the room registered with the step.
    logic                      both;
    logic                      over_high;
    logic                      over_low;
    logic signed [PHASE_W-1:0] hold_part;
    logic signed [PHASE_W-1:0] new_part;

    assign both = hold_valid_r && new_valid_r;
    assign over_high = both && !hold_step_r[PHASE_W-1] && !new_step_r[PHASE_W-1] &&
        (hold_step_r[ROOM_W-1:0] > ~new_step_r[ROOM_W-1:0]);
    assign over_low = both && hold_step_r[PHASE_W-1] && new_step_r[PHASE_W-1] &&
        (hold_step_r[ROOM_W-1:0] <= new_room_r);
    assign hold_part = hold_valid_r ? hold_step_r : '0;
    assign new_part = new_valid_r ? new_step_r : '0;

    // Merge the new step into the hold
    logic signed [PHASE_W-1:0] merged_sum;
    logic signed [PHASE_W-1:0] merged;

    assign merged_sum = hold_part + new_part;
    assign merged = over_high ? PHASE_W'(STEP_LIMIT) : over_low ? -PHASE_W'(STEP_LIMIT) :
        merged_sum;

    // Form the slot from the merged hold and the next piece
    logic signed [PHASE_W:0] piece_ext;
    logic signed [PHASE_W:0] slot_sum;
    logic signed [PHASE_W:0] slot_high;
    logic signed [PHASE_W:0] slot_low;
    logic signed [PHASE_W:0] slot_next;

    assign piece_ext = (PHASE_W + 1)'(piece) <<< NUDGE_SHIFT;
    assign slot_sum = (PHASE_W + 1)'(hold_part) + (PHASE_W + 1)'(new_part) + piece_ext;
    assign slot_high = (PHASE_W + 1)'(STEP_LIMIT) + piece_ext;
    assign slot_low = -(PHASE_W + 1)'(STEP_LIMIT) + piece_ext;
    assign slot_next = over_high ? slot_high : over_low ? slot_low : slot_sum;
    assign load = live && (!slot_valid_r || consume) &&
        (hold_valid_r || new_valid_r || (nudge_left_r != '0));

    // Queue steps for the next sample
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        new_valid_r  <= 1'b0;
        new_step_r   <= '0;
        new_room_r   <= '0;
        hold_valid_r <= 1'b0;
        hold_step_r  <= '0;
        nudge_left_r <= '0;
        slot_valid_r <= 1'b0;
        slot_step_r  <= '0;
      end else if (kill || !live) begin
        new_valid_r  <= 1'b0;
        hold_valid_r <= 1'b0;
        nudge_left_r <= '0;
        slot_valid_r <= 1'b0;
        slot_step_r  <= '0;
      end else begin
        new_valid_r <= i_nco[f].step;
        if (i_nco[f].step) begin
          new_step_r <= i_nco[f].phase_step;
          new_room_r <= ROOM_W'(-i_nco[f].phase_step);
        end
        if (load) begin
          hold_valid_r <= 1'b0;
        end else if (new_valid_r) begin
          hold_valid_r <= 1'b1;
          hold_step_r  <= merged;
        end
        nudge_left_r <= nudge_left_r - (load ? piece : '0) +
            (nudge_hit ? NUDGE_W'(i_ctrl.nudge_step) : '0);
        if (load) begin
          slot_valid_r <= 1'b1;
          slot_step_r  <= slot_next[PHASE_W-1:0];
        end else if (consume) begin
          slot_valid_r <= 1'b0;
          slot_step_r  <= '0;
        end
      end
    end

    // Delay chip events until three more samples have arrived
    // The first stage holds the carry and fraction of the phase sum as they
    // are, and the event is formed from them a cycle later, so the start
    // select and the take logic stay off the carry of the phase sum.
    logic               ev_pending_r;
    logic               ev_start_r;
    logic               ev_wrap_r;
    logic [ FINE_W-1:0] ev_sum_fine_r;
    logic [ FINE_W-1:0] ev_start_fine_r;
    logic               ev_take;
    logic [ FINE_W-1:0] ev_fine;
    logic               ev_take_r       [1:EVENTS-1];
    logic [ FINE_W-1:0] ev_fine_r       [1:EVENTS-1];
    logic [  SEL_W-1:0] ev_sel_r        [1:EVENTS-1] [TAPS];
    logic [   MU_W-1:0] ev_mu_r         [1:EVENTS-1] [TAPS];
    logic [DELAY_W-1:0] delay           [      TAPS];

    assign ev_take = ev_pending_r && (ev_start_r || ev_wrap_r);
    assign ev_fine = ev_start_r ? ev_start_fine_r : ev_sum_fine_r;
    assign delay[TAP_PROMPT] = DELAY_W'(DELAY_BASE) + DELAY_W'(ev_fine);
    assign delay[TAP_EARLY] = delay[TAP_PROMPT] + DELAY_W'(el_offset);
    assign delay[TAP_LATE] = delay[TAP_PROMPT] - DELAY_W'(el_offset);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ev_pending_r    <= 1'b0;
        ev_start_r      <= 1'b0;
        ev_wrap_r       <= 1'b0;
        ev_sum_fine_r   <= '0;
        ev_start_fine_r <= '0;
        for (int e = 1; e < EVENTS; e++) begin
          ev_take_r[e] <= 1'b0;
          ev_fine_r[e] <= '0;
        end
        for (int e = 1; e < EVENTS; e++) begin
          for (int t = 0; t < TAPS; t++) begin
            ev_sel_r[e][t] <= SEL_W'(2);
            ev_mu_r[e][t]  <= '0;
          end
        end
      end else if (kill) begin
        ev_pending_r <= 1'b0;
        for (int e = 1; e < EVENTS; e++) ev_take_r[e] <= 1'b0;
      end else if (in_valid_r) begin
        ev_pending_r    <= start_hit || advance;
        ev_start_r      <= start_hit;
        ev_wrap_r       <= wrap;
        ev_sum_fine_r   <= sum_fine;
        ev_start_fine_r <= start_phase_r[PHASE_W-1-:FINE_W];
        ev_take_r[1]    <= ev_take;
        ev_fine_r[1]    <= ev_fine;
        for (int e = 2; e < EVENTS; e++) begin
          ev_take_r[e] <= ev_take_r[e-1];
          ev_fine_r[e] <= ev_fine_r[e-1];
        end
        for (int t = 0; t < TAPS; t++) begin
          ev_sel_r[1][t] <= delay[t][DELAY_W-1:MU_W] + SEL_W'(delay[t][MU_W-1:0] != '0);
          ev_mu_r[1][t]  <= MU_W'(-delay[t][MU_W-1:0]);
        end
        for (int e = 2; e < EVENTS; e++) begin
          ev_sel_r[e] <= ev_sel_r[e-1];
          ev_mu_r[e]  <= ev_mu_r[e-1];
        end
      end
    end

    // Launch a chip once three more samples are in the history
    logic launch;

    assign launch = shifted_r && ev_take_r[EVENTS-1];

    // Select four history samples per tap
    for (genvar t = 0; t < TAPS; t++) begin : g_tap
      logic    [SEL_W-1:0] sel;
      sample_t             tap_y;

      assign sel = ev_sel_r[EVENTS-1][t];

      snf_farrow #(
          .MU_W(MU_W)
      ) u_farrow (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(launch),
          .i_xm1(hist_r[sel+SEL_W'(1)]),
          .i_x0(hist_r[sel]),
          .i_x1(hist_r[sel-SEL_W'(1)]),
          .i_x2(hist_r[sel-SEL_W'(2)]),
          .i_mu(ev_mu_r[EVENTS-1][t]),
          .o_y(tap_y)
      );

      if (t == TAP_EARLY) begin : g_early
        assign o_taps[f].early = tap_y;
      end else if (t == TAP_PROMPT) begin : g_prompt
        assign o_taps[f].prompt = tap_y;
      end else begin : g_late
        assign o_taps[f].late = tap_y;
      end
    end

    // Carry the strobe alongside the interpolators
    logic              strobe_r[FARROW_LATENCY];
    logic [FINE_W-1:0] fine_r  [FARROW_LATENCY];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int s = 0; s < FARROW_LATENCY; s++) begin
          strobe_r[s] <= 1'b0;
          fine_r[s]   <= '0;
        end
      end else begin
        strobe_r[0] <= launch && !kill;
        fine_r[0]   <= ev_fine_r[EVENTS-1];
        for (int s = 1; s < FARROW_LATENCY; s++) begin
          strobe_r[s] <= strobe_r[s-1] && !kill;
          fine_r[s]   <= fine_r[s-1];
        end
      end
    end

    assign o_taps[f].strobe = strobe_r[FARROW_LATENCY-1];
    assign o_taps[f].fine   = fine_r[FARROW_LATENCY-1];
    assign o_taps[f].index  = launch_index_r[FARROW_LATENCY-1];

`ifndef SYNTHESIS
    default disable iff (!i_rst_n);

    // Strobes only while running
    a_strobe_running :
    assert property (@(posedge i_clk) o_taps[f].strobe |-> running_r);

    // One launch per input sample
    a_launch_sample :
    assert property (@(posedge i_clk) strobe_r[0] |-> $past(shifted_r));

    // Increment stays inside one chip
    a_increment :
    assert property (@(posedge i_clk) advance |->
        (sum[SUM_W-1] == 1'b0) && (sum > {2'b00, phase_r}) &&
        (sum < {2'b00, phase_r} + (SUM_W'(1) << PHASE_W)));

    // DLL steps under a quarter chip, so a step and a nudge piece stay under half
    a_step_limit :
    assert property (@(posedge i_clk) i_nco[f].step |->
        (i_nco[f].phase_step <= PHASE_W'(STEP_LIMIT)) &&
        (i_nco[f].phase_step >= -PHASE_W'(STEP_LIMIT)));

    // Empty slot adds nothing to the phase
    a_slot_empty :
    assert property (@(posedge i_clk) !slot_valid_r |-> slot_step_r == '0);

    a_slot_limit :
    assert property (@(posedge i_clk) load |-> slot_next[PHASE_W] == slot_next[PHASE_W-1]);

    // Queued steps within STEP_LIMIT and the room of the new step in step
    a_hold_limit :
    assert property (@(posedge i_clk) hold_valid_r |->
        (hold_step_r <= PHASE_W'(STEP_LIMIT)) && (hold_step_r >= -PHASE_W'(STEP_LIMIT)));

    a_new_room :
    assert property (@(posedge i_clk) new_valid_r |->
        (new_room_r == ROOM_W'(-new_step_r)) &&
        (new_step_r <= PHASE_W'(STEP_LIMIT)) && (new_step_r >= -PHASE_W'(STEP_LIMIT)));

    // Merge equals the sum clamped to STEP_LIMIT
    a_merge_clamp :
    assert property (@(posedge i_clk) both |-> merged == (
        ((longint'(hold_step_r) + longint'(new_step_r)) > longint'(STEP_LIMIT)) ?
        PHASE_W'(STEP_LIMIT) :
        ((longint'(hold_step_r) + longint'(new_step_r)) < -longint'(STEP_LIMIT)) ?
        -PHASE_W'(STEP_LIMIT) : PHASE_W'(longint'(hold_step_r) + longint'(new_step_r))));

    // Nudge backlog in range
    a_nudge_range :
    assert property (@(posedge i_clk) (nudge_left_r < NUDGE_W'(1024)) &&
        (nudge_left_r > -NUDGE_W'(1024)));

    // Known outputs out of reset
    a_known_strobe :
    assert property (@(posedge i_clk) !$isunknown(o_taps[f].strobe));

    a_known_taps :
    assert property (@(posedge i_clk) o_taps[f].strobe |-> !$isunknown(o_taps[f]));
`endif
  end

endmodule
