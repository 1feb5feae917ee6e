// Verification levels and placement of verify runs

module snf_dwell_verify
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [INDEX_W-1:0] i_index,
    input logic [CODE_PHASE_W-1:0] i_acq_epoch,

    // Sequencing from the channel state machine
    input  logic                 i_start,
    input  logic [NUM_PEAKS-1:0] i_pass,
    input  logic                 i_release,
    output logic                 o_busy,
    output logic [  LEVEL_W-1:0] o_level,
    output logic                 o_done,
    output logic                 o_pass,

    // Results, the one in use held by the channel
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_result_t i_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        i_search_done,
    input  logic        i_verify_done,
    output logic        o_take,

    // Acquisition slot
    input  logic     i_runs_waiting,
    input  logic     i_runs_idle,
    input  logic     i_runs_open,
    output logic     o_acq_load,
    output acq_cmd_t o_acq_cmd,
    output logic     o_abort,

    // Generator slot
    input  logic     i_gen_busy,
    input  logic     i_gen_accept,
    output logic     o_gen_load,
    output gen_cmd_t o_gen_cmd,

    // Shared detection
    output logic                 o_detect_start,
    output logic [NUM_PEAKS-1:0] o_mask,
    input  logic                 i_detect_done,
    input  logic [NUM_PEAKS-1:0] i_detect_pass
);

  // Cycles for the placement to compare its start with the index
  localparam int COMPARE_CYCLES = 3;
  localparam int MOVE_CHIPS = 1;

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_QUEUE,
    STEP_WAIT,
    STEP_DETECT,
    STEP_PLACE,
    STEP_AIM,
    STEP_SLEW,
    STEP_SLEW_WAIT,
    STEP_SLEWING,
    STEP_TIMED
  } step_e;

  step_e                       step_r;
  logic     [     LEVEL_W-1:0] level_r;
  logic     [   NUM_PEAKS-1:0] mask_r;
  cell_t    [   NUM_PEAKS-1:0] cell_r;
  acq_cmd_t                    cmd_r;
  logic                        next_sent_r;
  logic                        next_stale_r;
  logic                        own_stale_r;
  logic     [CODE_PHASE_W-1:0] count_r;
  logic                        finish;
  logic                        passed;
  logic                        abort_r;
  logic                        detect_start_r;
  logic                        aim_start_r;
  logic                        aim_done;
  logic                        aim_ok;
  logic     [CODE_PHASE_W-1:0] aim_slew;
  logic     [     INDEX_W-1:0] aim_start_index;
  logic                        aim_in_time;
  // A verify run never jumps, because it keeps the offsets of its candidates
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        aim_jump;
  logic     [CODE_PHASE_W-1:0] aim_jump_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [     LEVEL_W-1:0] last_level;
  logic     [             2:0] level_index;
  logic                        acq_load;
  acq_cmd_t                    acq_cmd;
  logic                        gen_load;
  gen_cmd_t                    gen_cmd;
  logic                        take;
  logic                        move_r;
  logic     [CODE_PHASE_W-1:0] slew;

  assign last_level = (i_cfg.acq_levels == '0) ? LEVEL_W'(1) : i_cfg.acq_levels;
  assign level_index = 3'(level_r - LEVEL_W'(1));
  assign take = (step_r == STEP_WAIT) && i_verify_done && !own_stale_r;
  assign slew = move_r ? CODE_PHASE_W'(MOVE_CHIPS) : aim_slew;

  // End with the last level passed, every candidate failed, or no room to place a run
  assign passed = (step_r == STEP_DETECT) && i_detect_done && (i_detect_pass != '0) &&
      (level_r >= last_level);
  assign finish = !i_release && (passed || ((step_r == STEP_DETECT) && i_detect_done &&
      (i_detect_pass == '0)) || ((step_r == STEP_AIM) && aim_done && !aim_ok));

  // Place a run that loads its reference on the first chip of the candidates' result
  snf_dwell_aim u_aim (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (aim_start_r),
      .i_verify     (1'b1),
      .i_copy_phase (i_acq_epoch),
      .i_copy_chip  ('0),
      .i_main_index (i_result.dwell_start),
      .i_main_phase (i_result.ref_phase),
      .i_index      (i_index),
      .i_sf         (i_cfg.sf),
      .i_period     (i_cfg.code_period),
      .i_segments   (i_cfg.acq_segments),
      .i_window     (i_cfg.acq_window),
      .o_done       (aim_done),
      .o_ok         (aim_ok),
      .o_slew       (aim_slew),
      .o_jump       (aim_jump),
      .o_jump_phase (aim_jump_phase),
      .o_start_index(aim_start_index),
      .o_in_time    (aim_in_time)
  );

  // Fill the acquisition and generator slots
  always_comb begin
    acq_load = 1'b0;
    acq_cmd  = '0;
    gen_load = 1'b0;
    gen_cmd  = '0;
    if (!i_release) begin
      case (step_r)
        STEP_IDLE: begin
          // Queue level 2 in the cycle of the verdict, since the engine's queue closes early
          acq_load = i_start && !i_cfg.triggered && !i_runs_waiting;
          acq_cmd.mode = ACQ_RUN_VERIFY;
          acq_cmd.dwells = i_cfg.level[1].dwells;
          acq_cmd.verify_mask = i_pass;
          for (int i = 0; i < NUM_PEAKS; i++)
          acq_cmd.verify_location[i] = i_result.peak[i].location;
        end
        STEP_QUEUE: begin
          // Queue the level behind the running round with the locations of that round
          acq_load = !i_runs_waiting;
          acq_cmd.mode = ACQ_RUN_VERIFY;
          acq_cmd.dwells = i_cfg.level[level_index].dwells;
          acq_cmd.verify_mask = mask_r;
          acq_cmd.verify_location = cell_r;
        end
        STEP_WAIT: begin
          // Queue the next level behind the running one with the same locations
          acq_load = !i_cfg.triggered && (level_r < last_level) && !next_sent_r && !own_stale_r &&
              !i_runs_waiting && i_runs_open && !abort_r;
          acq_cmd = cmd_r;
          acq_cmd.dwells = i_cfg.level[level_index+1].dwells;
          acq_cmd.timed = 1'b0;
          acq_cmd.start_index = '0;
        end
        STEP_SLEW: begin
          gen_load     = !i_gen_busy;
          gen_cmd.op   = GEN_SLEW;
          gen_cmd.gen  = GEN_W'(GEN_ACQ);
          gen_cmd.slew = (CODE_PHASE_W + 1)'(slew);
        end
        STEP_TIMED: begin
          acq_load = aim_in_time && !i_runs_waiting;
          acq_cmd.mode = ACQ_RUN_VERIFY;
          acq_cmd.dwells = i_cfg.level[level_index].dwells;
          acq_cmd.timed = 1'b1;
          acq_cmd.start_index = aim_start_index;
          acq_cmd.verify_mask = mask_r;
          acq_cmd.verify_location = cell_r;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r         <= STEP_IDLE;
      level_r        <= LEVEL_W'(1);
      mask_r         <= '0;
      cell_r         <= '0;
      cmd_r          <= '0;
      next_sent_r    <= 1'b0;
      next_stale_r   <= 1'b0;
      own_stale_r    <= 1'b0;
      count_r        <= '0;
      abort_r        <= 1'b0;
      detect_start_r <= 1'b0;
      aim_start_r    <= 1'b0;
      move_r         <= 1'b0;
    end else begin
      abort_r        <= 1'b0;
      detect_start_r <= 1'b0;
      aim_start_r    <= 1'b0;

      // A new command starts with no level queued behind it
      if (acq_load && step_r != STEP_WAIT) begin
        cmd_r        <= acq_cmd;
        next_sent_r  <= 1'b0;
        next_stale_r <= 1'b0;
        own_stale_r  <= 1'b0;
      end

      if (i_release) begin
        step_r  <= STEP_IDLE;
        level_r <= LEVEL_W'(1);
        move_r  <= 1'b0;
      end else begin
        case (step_r)
          STEP_IDLE: begin
            if (i_start) begin
              level_r <= LEVEL_W'(2);
              mask_r  <= i_pass;
              for (int i = 0; i < NUM_PEAKS; i++) cell_r[i] <= i_result.peak[i].location;
              // A fixed reference never meets the candidate again, so stop the stream and place
              // a run that loads the candidate's code phase
              if (i_cfg.triggered) begin
                abort_r <= 1'b1;
                move_r  <= 1'b1;
                step_r  <= STEP_PLACE;
              end else begin
                step_r <= acq_load ? STEP_WAIT : STEP_QUEUE;
              end
            end
          end

          STEP_QUEUE: begin
            if (acq_load) step_r <= STEP_WAIT;
          end

          STEP_WAIT: begin
            if (acq_load) next_sent_r <= 1'b1;
            if (own_stale_r) begin
              // Place the level again once the overtaken command is taken and aborted
              if (i_runs_idle) step_r <= STEP_PLACE;
            end else if (i_verify_done) begin
              detect_start_r <= 1'b1;
              step_r         <= STEP_DETECT;
            end
          end

          STEP_DETECT: begin
            if (i_detect_done) begin
              if (i_detect_pass == '0 || level_r >= last_level) begin
                // Stop a level queued behind this one when every candidate failed
                abort_r <= (i_detect_pass == '0);
                step_r  <= STEP_IDLE;
                level_r <= LEVEL_W'(1);
              end else begin
                level_r <= level_r + 1'b1;
                mask_r  <= i_detect_pass;
                for (int i = 0; i < NUM_PEAKS; i++) cell_r[i] <= i_result.peak[i].location;
                next_sent_r <= 1'b0;
                if (next_sent_r && !next_stale_r) begin
                  step_r <= STEP_WAIT;
                end else begin
                  abort_r <= 1'b1;
                  move_r  <= i_cfg.triggered;
                  step_r  <= STEP_PLACE;
                end
              end
            end
          end

          STEP_PLACE: begin
            // Place a verify run that loads its reference so every candidate keeps its offset
            // In triggered mode the generator is moved by one chip first, because the engine
            // keeps a held reference when the generator has not moved since its last load.
            if (i_runs_idle && !i_gen_busy) begin
              if (move_r) begin
                step_r <= STEP_SLEW;
              end else begin
                aim_start_r <= 1'b1;
                step_r      <= STEP_AIM;
              end
            end
          end

          STEP_AIM: begin
            if (aim_done) begin
              count_r <= CODE_PHASE_W'(COMPARE_CYCLES);
              if (!aim_ok) begin
                step_r  <= STEP_IDLE;
                level_r <= LEVEL_W'(1);
              end else if (aim_slew == '0) begin
                step_r <= STEP_SLEWING;
              end else begin
                step_r <= STEP_SLEW;
              end
            end
          end

          STEP_SLEW: begin
            if (gen_load) step_r <= STEP_SLEW_WAIT;
          end

          STEP_SLEW_WAIT: begin
            // Wait out the slew at two chips per cycle, since a chip request would overtake it
            if (i_gen_accept) begin
              count_r <= CODE_PHASE_W'((slew + 1'b1) >> 1) + CODE_PHASE_W'(COMPARE_CYCLES);
              step_r  <= STEP_SLEWING;
            end
          end

          STEP_SLEWING: begin
            if (count_r == '0) begin
              move_r <= 1'b0;
              step_r <= move_r ? STEP_PLACE : STEP_TIMED;
            end else begin
              count_r <= count_r - 1'b1;
            end
          end

          STEP_TIMED: begin
            if (acq_load) begin
              step_r <= STEP_WAIT;
            end else if (!aim_in_time) begin
              step_r <= STEP_PLACE;
            end
          end

          default: step_r <= STEP_IDLE;
        endcase

        // Drop a command that a result overtook before the engine took it
        // The engine reads the locations of a level against the last round, and those of the
        // next level against the running one, so the command is aborted once taken.
        if (o_busy && (i_runs_waiting || acq_load) && !abort_r) begin
          if (next_sent_r || (step_r == STEP_WAIT && acq_load)) begin
            if (i_verify_done) begin
              next_stale_r <= 1'b1;
              abort_r      <= 1'b1;
            end
          end else if (i_search_done) begin
            own_stale_r <= 1'b1;
            abort_r     <= 1'b1;
          end
        end
      end
    end
  end

  assign o_busy         = step_r != STEP_IDLE;
  assign o_level        = level_r;
  assign o_done         = finish;
  assign o_pass         = passed;
  assign o_take         = take;
  assign o_acq_load     = acq_load;
  assign o_acq_cmd      = acq_cmd;
  assign o_abort        = abort_r;
  assign o_gen_load     = gen_load;
  assign o_gen_cmd      = gen_cmd;
  assign o_detect_start = detect_start_r;
  assign o_mask         = mask_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == STEP_IDLE)
  else $error("snf_dwell_verify: start while busy");

  a_no_triggered_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acq_load && i_cfg.triggered |-> step_r == STEP_TIMED)
  else $error("snf_dwell_verify: verify queued behind a triggered run");

  a_next_behind_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acq_load && step_r == STEP_WAIT |-> level_r < last_level)
  else $error("snf_dwell_verify: next level queued past the last level");
`endif

endmodule
