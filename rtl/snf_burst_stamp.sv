// Time stamp and code phase of data symbol 0

module snf_burst_stamp
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Burst control
    input logic i_clear,
    input logic i_arm,

    // Main finger
    /* verilator lint_off UNUSEDSIGNAL */
    input finger_status_t                i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [FINGER_W-1:0] i_main,

    // Configuration
    input logic [        SF_W-1:0] i_sf,
    input logic [CODE_PHASE_W-1:0] i_period,

    // Result, held until the next clear
    output logic                    o_done,
    output logic [     INDEX_W-1:0] o_stamp,
    output logic [      FINE_W-1:0] o_fine,
    output logic [CODE_PHASE_W-1:0] o_phase
);

  localparam int MARK_CHIPS_W = 10;
  localparam int TIME_W = INDEX_W + FINE_W;
  localparam int HALF_W = TIME_W / 2;
  localparam int MARK_W = 26;
  localparam int DELTA_W = 18;
  localparam logic [DELTA_W-1:0] NOMINAL_DELTA = DELTA_W'(1 << 17);
  localparam int SYMBOLS_W = 7;
  localparam int Q_W = 24;
  localparam int REDUCE_STEPS = Q_W;
  localparam int SHIFT_W = Q_W + REDUCE_STEPS;
  localparam int STAMP_OFFSET = 64 * RRC_DELAY - 32;
  localparam int COUNT_W = 5;

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_WATCH,
    STATE_FUTURE,
    STATE_CHIPS,
    STATE_LOAD,
    STATE_MULTIPLY,
    STATE_TIME_LOW,
    STATE_TIME_HIGH,
    STATE_BACK_LOW,
    STATE_BACK_HIGH,
    STATE_STAMP_LOW,
    STATE_STAMP_HIGH,
    STATE_REDUCE,
    STATE_PHASE,
    STATE_WRAP,
    STATE_DONE
  } state_e;

  state_e                   state_r;

  // Follow the main finger's chips
  logic                     have_previous_r;
  logic   [SYM_INDEX_W-1:0] previous_symbol_r;
  logic   [SYM_INDEX_W-1:0] previous_symbol_next_r;
  logic   [       SF_W-1:0] previous_chip_next_r;
  logic                     previous_wraps_r;
  logic   [       SF_W-1:0] last_chip_r;
  logic   [   FINGER_W-1:0] main_r;
  logic                     continuous;
  logic                     main_changed;

  assign main_changed = (i_main != main_r);
  // Successor of the previous chip, prepared when that chip arrived
  assign continuous = have_previous_r && (previous_wraps_r ?
      (i_status.sym_index == previous_symbol_next_r && i_status.chip_in_sym == '0) :
      (i_status.sym_index == previous_symbol_r && i_status.chip_in_sym == previous_chip_next_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_previous_r <= 1'b0;
      main_r          <= '0;
    end else begin
      main_r <= i_main;
      if (main_changed || i_clear) begin
        have_previous_r <= 1'b0;
      end else if (i_status.chip_valid) begin
        have_previous_r <= 1'b1;
      end
    end
    last_chip_r <= i_sf - 1'b1;
    if (i_status.chip_valid) begin
      previous_symbol_r      <= i_status.sym_index;
      previous_symbol_next_r <= i_status.sym_index + 1'b1;
      previous_chip_next_r   <= i_status.chip_in_sym + 1'b1;
      previous_wraps_r       <= (i_status.chip_in_sym == last_chip_r);
    end
  end

  // Measure 1024 chips of the main finger in 1/64 samples
  logic [MARK_CHIPS_W-1:0] mark_chips_r;
  logic [             1:0] marks_r;
  logic                    mark_1_r;
  logic [      MARK_W-1:0] mark_time_1_r;
  logic [      MARK_W-1:0] mark_time_r;
  logic [      MARK_W-1:0] mark_delta;
  logic [     DELTA_W-1:0] delta_r;

  assign mark_delta = mark_time_1_r - mark_time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || main_changed) begin
      mark_chips_r <= '0;
      marks_r      <= '0;
      mark_1_r     <= 1'b0;
    end else begin
      mark_1_r <= i_status.chip_valid && (mark_chips_r == '0);
      if (i_status.chip_valid) mark_chips_r <= mark_chips_r + 1'b1;
      if (mark_1_r) begin
        mark_time_r <= mark_time_1_r;
        if (marks_r != 2'd2) marks_r <= marks_r + 1'b1;
      end
    end
    mark_time_1_r <= {i_status.chip_index[MARK_W-FINE_W-1:0], 6'd0} - MARK_W'({i_status.fine, 1'b0});
    if (!i_rst_n || i_clear || main_changed) begin
      delta_r <= NOMINAL_DELTA;
    end else if (mark_1_r && marks_r != '0) begin
      delta_r <= (mark_delta[MARK_W-1:DELTA_W] != '0) ? '1 : mark_delta[DELTA_W-1:0];
    end
  end

  // Chip of the new frame and the arithmetic back to data symbol 0
  logic [       INDEX_W-1:0] chip_index_r;
  logic [        FINE_W-1:0] chip_fine_r;
  logic [  CODE_PHASE_W-1:0] chip_phase_r;
  logic [     SYMBOLS_W-1:0] symbols_r;
  logic [           Q_W-1:0] chips_r;
  logic [           Q_W-1:0] multiplier_r;
  logic [       DELTA_W-1:0] delta_used_r;
  logic [       DELTA_W-1:0] product_high_r;
  logic [           Q_W-1:0] product_low_r;
  logic [       COUNT_W-1:0] count_r;
  logic [SF_W+SYMBOLS_W-1:0] sf_shift_r;
  logic [        HALF_W-1:0] time_low_r;
  logic                      time_borrow_r;
  logic [        HALF_W-1:0] time_high_r;
  logic [        HALF_W-1:0] back_low_r;
  logic                      back_borrow_r;
  logic [        HALF_W-1:0] back_high_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        HALF_W-1:0] stamp_low_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      stamp_borrow_r;
  logic [        HALF_W-1:0] stamp_high_r;
  logic [           Q_W-1:0] remainder_r;
  logic [       SHIFT_W-1:0] period_shift_r;
  logic [    CODE_PHASE_W:0] phase_r;
  logic                      done_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   Q_W+DELTA_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [              31:0] back_chips_time;
  logic [         DELTA_W:0] product_sum;
  logic                      new_frame;
  logic                      symbol_zero;

  assign new_frame = i_status.chip_valid && !continuous && have_previous_r && !main_changed;
  assign symbol_zero = i_status.chip_valid && (i_status.sym_index == '0) &&
      (i_status.chip_in_sym == '0);
  assign product = {product_high_r, product_low_r};
  assign back_chips_time = product[Q_W+DELTA_W-1:MARK_CHIPS_W];
  assign product_sum = {1'b0, product_high_r} + (multiplier_r[0] ? {1'b0, delta_used_r} : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= STATE_IDLE;
      done_r  <= 1'b0;
    end else begin
      case (state_r)
        STATE_IDLE: begin
          if (i_arm) state_r <= STATE_WATCH;
        end

        STATE_WATCH: begin
          // The first break in the chip sequence is the new symbol frame
          if (new_frame) begin
            chip_index_r <= i_status.chip_index;
            chip_fine_r  <= i_status.fine;
            chip_phase_r <= i_status.code_phase;
            symbols_r    <= i_status.sym_index[SYMBOLS_W-1:0];
            chips_r      <= Q_W'(i_status.chip_in_sym);
            sf_shift_r   <= (SF_W + SYMBOLS_W)'(i_sf);
            count_r      <= '0;
            if (i_status.sym_index[SYM_INDEX_W-1]) begin
              state_r <= STATE_FUTURE;
            end else if (i_status.sym_index >= SYM_INDEX_W'(1 << SYMBOLS_W)) begin
              state_r <= STATE_IDLE;
            end else begin
              state_r <= STATE_CHIPS;
            end
          end
        end

        STATE_FUTURE: begin
          // Data symbol 0 has not started: take its first chip directly
          if (symbol_zero) begin
            chip_index_r <= i_status.chip_index;
            chip_fine_r  <= i_status.fine;
            chip_phase_r <= i_status.code_phase;
            symbols_r    <= '0;
            chips_r      <= '0;
            count_r      <= '0;
            state_r      <= STATE_CHIPS;
          end
        end

        STATE_CHIPS: begin
          // q = m * SF + c by shift and add over the seven symbol bits
          if (symbols_r[count_r[2:0]]) chips_r <= chips_r + sf_shift_r;
          sf_shift_r <= sf_shift_r << 1;
          count_r    <= count_r + 1'b1;
          if (count_r == COUNT_W'(SYMBOLS_W - 1)) state_r <= STATE_LOAD;
        end

        STATE_LOAD: begin
          count_r <= '0;
          state_r <= STATE_MULTIPLY;
        end

        STATE_MULTIPLY: begin
          count_r <= count_r + 1'b1;
          if (count_r == COUNT_W'(Q_W - 1)) state_r <= STATE_TIME_LOW;
        end

        STATE_TIME_LOW:  state_r <= STATE_TIME_HIGH;
        STATE_TIME_HIGH: state_r <= STATE_BACK_LOW;
        STATE_BACK_LOW:  state_r <= STATE_BACK_HIGH;
        STATE_BACK_HIGH: state_r <= STATE_STAMP_LOW;
        STATE_STAMP_LOW: state_r <= STATE_STAMP_HIGH;
        STATE_STAMP_HIGH: begin
          count_r <= '0;
          state_r <= STATE_REDUCE;
        end

        STATE_REDUCE: begin
          count_r <= count_r + 1'b1;
          if (count_r == COUNT_W'(REDUCE_STEPS - 1)) state_r <= STATE_PHASE;
        end

        STATE_PHASE: state_r <= STATE_WRAP;
        STATE_WRAP: begin
          done_r  <= 1'b1;
          state_r <= STATE_DONE;
        end

        STATE_DONE: begin
        end

        default: state_r <= STATE_IDLE;
      endcase
    end
  end

  // Datapath of the calculation steps
  always_ff @(posedge i_clk) begin
    case (state_r)
      STATE_LOAD: begin
        multiplier_r   <= chips_r;
        delta_used_r   <= delta_r;
        product_high_r <= '0;
        product_low_r  <= '0;
      end
      STATE_MULTIPLY: begin
        // q * delta with the product's low bits retiring one per step
        product_high_r <= product_sum[DELTA_W:1];
        product_low_r  <= {product_sum[0], product_low_r[Q_W-1:1]};
        multiplier_r   <= multiplier_r >> 1;
      end
      STATE_TIME_LOW: begin
        {time_borrow_r, time_low_r} <= {1'b0, chip_index_r[HALF_W-FINE_W-1:0], 6'd0} -
            (HALF_W + 1)'({chip_fine_r, 1'b0});
        remainder_r <= chips_r;
      end
      STATE_TIME_HIGH: begin
        time_high_r <= chip_index_r[INDEX_W-1:HALF_W-FINE_W] - HALF_W'(time_borrow_r);
      end
      STATE_BACK_LOW: begin
        {back_borrow_r, back_low_r} <= {1'b0, time_low_r} -
            (HALF_W + 1)'(back_chips_time[HALF_W-1:0]);
      end
      STATE_BACK_HIGH: begin
        back_high_r <= time_high_r - HALF_W'(back_chips_time[31:HALF_W]) - HALF_W'(back_borrow_r);
      end
      STATE_STAMP_LOW: begin
        {stamp_borrow_r, stamp_low_r} <= {1'b0, back_low_r} - (HALF_W + 1)'(STAMP_OFFSET);
      end
      STATE_STAMP_HIGH: begin
        stamp_high_r   <= back_high_r - HALF_W'(stamp_borrow_r);
        period_shift_r <= SHIFT_W'({i_period, (REDUCE_STEPS - 1)'(0)});
      end
      STATE_REDUCE: begin
        if (period_shift_r[SHIFT_W-1:Q_W] == '0 && remainder_r >= period_shift_r[Q_W-1:0]) begin
          remainder_r <= remainder_r - period_shift_r[Q_W-1:0];
        end
        period_shift_r <= period_shift_r >> 1;
      end
      STATE_PHASE: begin
        phase_r <= {1'b0, chip_phase_r} - (CODE_PHASE_W + 1)'(remainder_r);
      end
      STATE_WRAP: begin
        if (phase_r[CODE_PHASE_W]) phase_r <= phase_r + (CODE_PHASE_W + 1)'(i_period);
      end
      default: begin
      end
    endcase
  end

  logic [FINE_W-1:0] fine_samples;
  assign fine_samples = -back_low_r[FINE_W-1:0];

  assign o_done = done_r;
  assign o_stamp = {stamp_high_r, stamp_low_r[HALF_W-1:FINE_W]};
  // Times run in 1/64 sample, and the report's fine field is in 1/64 chip
  assign o_fine = FINE_W'(({1'b0, fine_samples} + 7'd1) >> 1);
  assign o_phase = phase_r[CODE_PHASE_W-1:0];

`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r inside {STATE_IDLE, STATE_WATCH,
      STATE_FUTURE, STATE_CHIPS, STATE_LOAD, STATE_MULTIPLY, STATE_TIME_LOW, STATE_TIME_HIGH, STATE_BACK_LOW,
      STATE_BACK_HIGH, STATE_STAMP_LOW, STATE_STAMP_HIGH, STATE_REDUCE, STATE_PHASE, STATE_WRAP,
      STATE_DONE})
  else $error("snf_burst_stamp: illegal state");
`endif

endmodule
