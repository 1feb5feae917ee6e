// Sunfish-DSSS shared types

package snf_pkg;

  // Widths
  localparam int SAMPLE_W = 12;
  localparam int INDEX_W = 48;
  localparam int STAMP_W = 64;
  localparam int PHASE_W = 32;
  localparam int FREQ_W = 32;
  localparam int FINE_W = 6;
  localparam int CODE_PHASE_W = 24;
  localparam int LFSR_W = 24;
  localparam int SF_W = 17;
  localparam int SYM_INDEX_W = 20;
  localparam int DUMP_W = 28;
  localparam int DISC_W = 32;
  localparam int GAIN_W = 16;
  localparam int POWER_W = 32;
  localparam int COEF_W = 16;
  localparam int SOFT_W = 6;
  localparam int CORDIC_W = 16;
  localparam int ANGLE_W = 12;
  localparam int SEQ_W = 32;

  // Rake and generators
  localparam int NUM_FINGERS = 4;
  localparam int FINGER_W = 2;
  localparam int NUM_GENS = 5;
  localparam int GEN_W = 3;
  localparam int GEN_ACQ = 4;
  localparam int NUM_HYPS = 16;
  localparam int HYP_W = 4;

  // Frontend filter
  localparam int RRC_TAPS = 33;
  localparam int RRC_COEFS = 17;
  localparam int RRC_DELAY = 16;

  // Acquisition engine
  localparam int ACQ_CHIPS = 1024;
  localparam int ACQ_SEGMENTS = 16;
  localparam int ACQ_SEGMENT_CHIPS = 64;
  localparam int ACQ_BINS = 16;
  localparam int BIN_W = 4;
  localparam int ACQ_OFFSETS = 2048;
  localparam int OFFSET_W = 11;
  localparam int ACQ_CELL_W = 16;
  // Hand-off carrier word less the search centre, in 1/128 bin
  localparam int BIN_OFFSET_W = BIN_W + 8;
  localparam int ACQ_DWELLS_W = 10;
  localparam int NOISE_W = 32;
  localparam int NUM_PEAKS = 8;
  localparam int NUM_LEVELS = 8;
  localparam int LEVEL_W = 4;
  localparam int THRESH_W = 16;

  // Stored code
  localparam int CODE_WORDS = 64;
  localparam int CODE_WORD_W = 64;
  localparam int CODE_ADDR_W = 6;
  localparam int CODE_CHIPS = 4096;

  // Output
  localparam int AXIS_W = 64;
  localparam int KEEP_W = 8;
  localparam int FIFO_DEPTH = 1024;
  localparam int REPORT_WORDS = 5;
  localparam int UW_MAX = 64;
  localparam int UW_BITS = 128;
  localparam int DATA_SYMBOLS_W = 20;

  // Registers
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam logic [31:0] SNF_ID = 32'h534E_4601;

  // Channel states
  typedef enum logic [2:0] {
    CH_IDLE    = 3'd0,
    CH_SEARCH  = 3'd1,
    CH_VERIFY  = 3'd2,
    CH_HANDOFF = 3'd3,
    CH_TRACK   = 3'd4,
    CH_REACQ   = 3'd5
  } channel_state_e;

  // Report status codes
  typedef enum logic [7:0] {
    STATUS_COMPLETE  = 8'd0,
    STATUS_UW_MISS   = 8'd1,
    STATUS_TRUNCATED = 8'd2,
    STATUS_LOST      = 8'd3
  } report_status_e;

  typedef enum logic [7:0] {
    TRUNC_NONE     = 8'd0,
    TRUNC_OVERFLOW = 8'd1,
    TRUNC_REACQ    = 8'd2,
    TRUNC_ABORT    = 8'd3,
    TRUNC_LOST     = 8'd4
  } trunc_code_e;

  // Interrupt bits
  typedef enum int {
    IRQ_BURST_DONE = 0,
    IRQ_UW_MISS    = 1,
    IRQ_TRUNCATED  = 2,
    IRQ_LOST_BURST = 3,
    IRQ_CFG_ERROR  = 4,
    IRQ_OVERFLOW   = 5,
    IRQ_LOCK_LOSS  = 6,
    IRQ_HANDOFF    = 7
  } irq_bit_e;
  localparam int IRQ_W = 8;

  // Statistics counters
  typedef enum int {
    STAT_HANDOFFS      = 0,
    STAT_FALSE_ALARMS  = 1,
    STAT_UW_MISSES     = 2,
    STAT_LOCK_LOSSES   = 3,
    STAT_REACQS        = 4,
    STAT_BURSTS_DONE   = 5,
    STAT_BURSTS_TRUNC  = 6,
    STAT_SYMBOLS       = 7,
    STAT_DROPPED_WORDS = 8,
    STAT_LOST_BURSTS   = 9
  } stat_e;
  localparam int NUM_STATS = 10;
  localparam int STAT_W = 32;

  // Configuration error codes, 16 unused
  typedef enum logic [7:0] {
    CFG_ERR_NONE         = 8'd0,
    CFG_ERR_SF           = 8'd1,
    CFG_ERR_CODE_PERIOD  = 8'd2,
    CFG_ERR_LFSR_DEGREE  = 8'd3,
    CFG_ERR_SEGMENTS     = 8'd4,
    CFG_ERR_WINDOW       = 8'd5,
    CFG_ERR_LEVELS       = 8'd6,
    CFG_ERR_LEVEL_DWELLS = 8'd7,
    CFG_ERR_EL_OFFSET    = 8'd8,
    CFG_ERR_UW_LENGTH    = 8'd9,
    CFG_ERR_DATA_SYMBOLS = 8'd10,
    CFG_ERR_DUMP_CHIPS   = 8'd11,
    CFG_ERR_PATH_WINDOW  = 8'd12,
    CFG_ERR_UW_MAX_ERR   = 8'd13,
    CFG_ERR_LOCK_DWELL   = 8'd14,
    CFG_ERR_AGC_SHIFT    = 8'd15,
    CFG_ERR_IN_SHIFT     = 8'd17,
    CFG_ERR_SLIP         = 8'd18,
    CFG_ERR_SHORT_WINDOW = 8'd19
  } cfg_error_e;

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_UPDATE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_NUDGE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_ERROR = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_GAIN = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_POWER = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_FREQ = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_DISC = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_BURST_SEQ = 12'h030;

  localparam logic [APB_ADDR_W-1:0] REG_MODE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_SF = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_PERIOD = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_LFSR_DEGREE = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_LFSR_A_POLY = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_LFSR_A_FILL = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_LFSR_B_POLY = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_LFSR_B_FILL = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_FRONTEND = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_SEARCH_CENTRE = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_FLL = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_AFC = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_SCALE = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_SLIP = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_LEVEL_BASE = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_PATH = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_REACQ = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_FINGER = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] REG_DUMP = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] REG_LOCK = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] REG_SYMBOL = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] REG_UW = 12'h0B8;
  localparam logic [APB_ADDR_W-1:0] REG_DATA_SYMBOLS = 12'h0BC;
  localparam logic [APB_ADDR_W-1:0] REG_UW_PATTERN_BASE = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_RRC_BASE = 12'h180;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_BASE = 12'h800;

  // Complex sample
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } sample_t;

  // Active configuration
  typedef struct packed {
    logic [ACQ_DWELLS_W-1:0] dwells;
    logic [THRESH_W-1:0]     thresh;
  } level_cfg_t;

  typedef struct packed {
    // Mode
    logic dqpsk;
    logic stored_code;
    logic triggered;
    logic dot_disc;

    // Code and symbol
    logic [SF_W-1:0]         sf;
    logic [CODE_PHASE_W-1:0] code_period;
    logic [4:0]              lfsr_degree;
    logic [LFSR_W-1:0]       lfsr_a_poly;
    logic [LFSR_W-1:0]       lfsr_a_fill;
    logic [LFSR_W-1:0]       lfsr_b_poly;
    logic [LFSR_W-1:0]       lfsr_b_fill;

    // Frontend
    logic [3:0]                  dc_shift;
    logic [3:0]                  agc_shift;
    logic [GAIN_W-1:0]           agc_target;
    logic [RRC_COEFS*COEF_W-1:0] rrc_coef;

    // Carrier
    logic [FREQ_W-1:0] search_centre;
    logic [4:0]        fll_k1;
    logic [4:0]        fll_k2;
    logic [15:0]       fll_dumps;
    logic [2:0]        fll_steps;
    logic [3:0]        afc_avg_shift;
    logic [4:0]        afc_gain;

    // Acquisition
    logic [4:0]                  acq_segments;
    logic [OFFSET_W:0]           acq_window;
    logic [3:0]                  acq_in_shift;
    logic [4:0]                  acq_mag_shift;
    logic [LEVEL_W-1:0]          acq_levels;
    logic signed [31:0]          acq_slip;
    level_cfg_t [NUM_LEVELS-1:0] level;

    // Path search and reacquisition
    logic [THRESH_W-1:0] path_thresh;
    logic [5:0]          path_window;
    logic [5:0]          reacq_window;
    logic [15:0]         reacq_timeout;

    // Fingers
    logic [5:0]      el_offset;
    logic [4:0]      dll_k1;
    logic [4:0]      dll_k2;
    logic [7:0]      lock_max;
    logic [SF_W-1:0] dump_chips;
    logic [7:0]      lock_dwell;
    logic [15:0]     lock_thresh;

    // Symbol unit
    logic [3:0] stl_shift;
    logic [5:0] stl_limit;
    logic [3:0] soft_shift;

    // Burst framing
    logic [6:0]                uw_len;
    logic [6:0]                uw_max_err;
    logic [15:0]               uw_timeout;
    logic [UW_BITS-1:0]        uw_pattern;
    logic [DATA_SYMBOLS_W-1:0] data_symbols;
  } cfg_t;

  // Immediate controls
  typedef struct packed {
    logic                enable;
    logic                agc_freeze;
    logic                stats_clear;
    logic                nudge_valid;
    logic [FINGER_W-1:0] nudge_finger;
    logic signed [7:0]   nudge_step;
  } ctrl_t;

  // Stored code write, one strobe per byte
  typedef struct packed {
    logic                     valid;
    logic [CODE_ADDR_W-1:0]   addr;
    logic [CODE_WORD_W-1:0]   data;
    logic [CODE_WORD_W/8-1:0] strb;
  } code_write_t;

  // Expand stored-code byte strobes to a bit mask
  function automatic logic [CODE_WORD_W-1:0] code_mask(logic [CODE_WORD_W/8-1:0] strb);
    logic [CODE_WORD_W-1:0] mask;
    for (int b = 0; b < CODE_WORD_W / 8; b++) mask[b*8+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // Merge a strobed write into a stored-code word
  function automatic logic [CODE_WORD_W-1:0] code_merge(
      logic [CODE_WORD_W-1:0] word, logic [CODE_WORD_W-1:0] data, logic [CODE_WORD_W/8-1:0] strb);
    return (data & code_mask(strb)) | (word & ~code_mask(strb));
  endfunction

  // Interpolator taps of one finger
  typedef struct packed {
    logic               strobe;
    logic [INDEX_W-1:0] index;
    logic [FINE_W-1:0]  fine;
    sample_t            early;
    sample_t            prompt;
    sample_t            late;
  } chip_taps_t;

  // Timing NCO control of one finger
  typedef struct packed {
    logic                      arm;
    logic [INDEX_W-1:0]        start_index;
    logic [PHASE_W-1:0]        start_phase;
    logic [PHASE_W-1:0]        freq;
    logic                      stop;
    logic                      step;
    logic signed [PHASE_W-1:0] phase_step;
    logic                      freq_valid;
  } nco_ctrl_t;

  // Code chip of one generator
  typedef struct packed {
    logic                    chip;
    logic                    sym_start;
    logic                    sym_mid;
    logic [SF_W-1:0]         chip_in_sym;
    logic [SYM_INDEX_W-1:0]  sym_index;
    logic [CODE_PHASE_W-1:0] epoch;
  } code_chip_t;

  // Generator commands
  typedef enum logic [2:0] {
    GEN_COPY  = 3'd0,
    GEN_SLEW  = 3'd1,
    GEN_JUMP  = 3'd2,
    GEN_RESET = 3'd3
  } gen_op_e;

  typedef struct packed {
    gen_op_e                      op;
    logic [GEN_W-1:0]             gen;
    logic [GEN_W-1:0]             source;
    logic signed [CODE_PHASE_W:0] slew;
    logic [CODE_PHASE_W-1:0]      phase;
  } gen_cmd_t;

  // Generator jump length
  localparam int JUMP_COUNT_W = 7;
  localparam int JUMP_BOUND = 128;
  localparam int JUMP_STORED_WORK = 16;
  localparam int JUMP_HORNER_STEPS = 6;

  // Work cycles of a jump, before the two cycles of conversion and the load. A Gold jump squares
  // once per bit of P - 1 in ceil(d/6) cycles and collects the first 2d - 1 chips meanwhile.
  function automatic logic [JUMP_COUNT_W-1:0] jump_work(logic stored, logic [4:0] degree,
                                                        logic [CODE_PHASE_W-1:0] period);
    logic [CODE_PHASE_W-1:0] last_phase;
    logic [4:0] bits;
    logic [2:0] parts;
    logic [JUMP_COUNT_W-1:0] power;
    logic [JUMP_COUNT_W-1:0] chips;

    last_phase = period - CODE_PHASE_W'(1);
    bits = 5'd1;
    for (int b = 1; b < CODE_PHASE_W; b++) begin
      if (last_phase[b]) bits = 5'(b + 1);
    end
    parts = 3'd1;
    if (degree > 5'(JUMP_HORNER_STEPS)) parts = 3'd2;
    if (degree > 5'(2 * JUMP_HORNER_STEPS)) parts = 3'd3;
    if (degree > 5'(3 * JUMP_HORNER_STEPS)) parts = 3'd4;
    power = JUMP_COUNT_W'(bits) * JUMP_COUNT_W'(parts);
    chips = JUMP_COUNT_W'({degree, 1'b0}) - JUMP_COUNT_W'(1);
    if (stored) return JUMP_COUNT_W'(JUMP_STORED_WORK);
    return (power > chips) ? power : chips;
  endfunction

  // Cycles from the acceptance of a jump to the new state of its generator
  function automatic logic [JUMP_COUNT_W-1:0] jump_cycles(logic stored, logic [4:0] degree,
                                                          logic [CODE_PHASE_W-1:0] period);
    return jump_work(stored, degree, period) + JUMP_COUNT_W'(4);
  endfunction

  // Symbol phase command to every generator
  typedef struct packed {
    logic                          valid;
    logic signed [SF_W:0]          delta;
    logic signed [SYM_INDEX_W-1:0] index_offset;
  } sym_phase_cmd_t;

  // Acquisition reference chips
  typedef struct packed {
    logic       valid;
    logic [1:0] chips;
  } ref_chips_t;

  // Finger to symbol unit
  typedef struct packed {
    logic                   valid;
    sample_t                chip;
    logic                   sym_start;
    logic                   sym_mid;
    logic [SF_W-1:0]        chip_in_sym;
    logic [SYM_INDEX_W-1:0] sym_index;
  } wiped_chip_t;

  // Prompt dump of one finger
  typedef struct packed {
    logic                     valid;
    logic signed [DUMP_W-1:0] re;
    logic signed [DUMP_W-1:0] im;
    logic                     sym_aligned;
  } prompt_dump_t;

  // Finger state
  typedef struct packed {
    logic                     active;
    logic                     locked;
    logic [7:0]               lock_count;
    logic                     lock_faint;
    logic                     chip_valid;
    logic [INDEX_W-1:0]       chip_index;
    logic [CODE_PHASE_W-1:0]  code_phase;
    logic [FINE_W-1:0]        fine;
    logic                     sym_start;
    logic [SF_W-1:0]          chip_in_sym;
    logic [SYM_INDEX_W-1:0]   sym_index;
    logic signed [DISC_W-1:0] disc;
    logic [FREQ_W-1:0]        nco_freq;
  } finger_status_t;

  // Finger assignment
  typedef struct packed {
    logic                assign_valid;
    logic                release_valid;
    logic [FINGER_W-1:0] finger;
    logic [INDEX_W-1:0]  start_index;
    logic [PHASE_W-1:0]  nco_phase;
    logic [PHASE_W-1:0]  nco_freq;
  } finger_cmd_t;

  // Acquisition run command
  typedef enum logic [1:0] {
    ACQ_RUN_SEARCH = 2'd0,
    ACQ_RUN_VERIFY = 2'd1,
    ACQ_RUN_PATH   = 2'd2
  } acq_run_e;

  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic [BIN_W-1:0]    bin;
  } cell_t;

  typedef struct packed {
    acq_run_e                mode;
    logic [ACQ_DWELLS_W-1:0] dwells;
    logic                    new_round;
    logic                    stream;
    logic                    timed;
    logic                    whole;
    logic [INDEX_W-1:0]      start_index;
    logic [NUM_PEAKS-1:0]    verify_mask;
    cell_t [NUM_PEAKS-1:0]   verify_location;
  } acq_cmd_t;

  typedef struct packed {
    logic                  valid;
    logic [ACQ_CELL_W-1:0] energy;
    cell_t                 location;
    logic                  flat;
    logic [ACQ_CELL_W-1:0] energy_below;
    logic [ACQ_CELL_W-1:0] energy_above;
  } peak_t;

  typedef struct packed {
    logic                    done;
    acq_run_e                mode;
    peak_t [NUM_PEAKS-1:0]   peak;
    peak_t                   centre;
    peak_t                   strongest;
    logic [NOISE_W-1:0]      noise_sum;
    logic [CODE_PHASE_W-1:0] ref_phase;
    logic [INDEX_W-1:0]      dwell_start;
  } acq_result_t;

  // Carrier commands from channel control
  typedef struct packed {
    logic               set_valid;
    logic [FREQ_W-1:0]  set_freq;
    logic               restore;
    logic               fll_start;
    logic               afc_start;
    logic               discard;
    logic               fll_bias_valid;
    logic [ANGLE_W-1:0] fll_bias;
  } carrier_cmd_t;

  // Hypothesis decision to burst framing
  typedef struct packed {
    logic                     valid;
    logic [HYP_W-1:0]         hyp;
    logic [SYM_INDEX_W-1:0]   sym_index;
    logic signed [SOFT_W-1:0] soft0;
    logic signed [SOFT_W-1:0] soft1;
  } hyp_decision_t;

  // Data decision to burst framing
  typedef struct packed {
    logic                      valid;
    logic [SYM_INDEX_W-1:0]    sym_index;
    logic                      erasure;
    logic signed [SOFT_W-1:0]  soft0;
    logic signed [SOFT_W-1:0]  soft1;
    logic [CORDIC_W-1:0]       mag;
    logic signed [ANGLE_W-1:0] phase_error;
    logic [NUM_FINGERS-1:0]    fingers;
  } data_decision_t;

  // Combined differential phase to the AFC
  typedef struct packed {
    logic                      valid;
    logic signed [ANGLE_W-1:0] phase;
    logic [CORDIC_W-1:0]       mag;
  } diff_phase_t;

  // Symbol timing commands from burst framing
  typedef struct packed {
    logic                   burst_start;
    logic                   uw_found;
    logic [HYP_W-1:0]       hyp;
    logic [SYM_INDEX_W-1:0] data_start;
    logic                   burst_end;
  } timing_cmd_t;

  // Burst events to channel control
  typedef struct packed {
    logic start;
    logic uw_found;
    logic uw_miss;
    logic complete;
    logic truncated;
    logic aborted;
    logic in_burst;
    logic ending;
  } burst_event_t;

  // Soft symbol to the output unit
  typedef struct packed {
    logic                     valid;
    logic                     pair;
    logic signed [SOFT_W-1:0] soft0;
    logic signed [SOFT_W-1:0] soft1;
    logic                     last;
  } soft_symbol_t;

  // Report word to the output unit
  typedef struct packed {
    logic              valid;
    logic [AXIS_W-1:0] data;
    logic              last;
  } report_word_t;

  // Output unit state for the report
  typedef struct packed {
    logic                      reserved;
    logic                      overflow;
    logic [DATA_SYMBOLS_W-1:0] delivered;
  } out_status_t;

  // Burst opening toward the output unit
  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] seq;
  } burst_open_t;

  // Output unit events for statistics and interrupts
  typedef struct packed {
    logic symbol;
    logic dropped_word;
    logic overflow;
    logic lost_burst;
  } out_event_t;

  // Channel control events for statistics and interrupts
  typedef struct packed {
    logic handoff;
    logic false_alarm;
    logic lock_loss;
    logic reacq;
    logic reacq_timeout;
    logic boundary;
  } dwell_event_t;

  // Direction turn of the fine timing and the boundary bank
  localparam int DIRECTION_TURN_W = 6;
  localparam int DIRECTION_TABLE_W = 8;

  function automatic logic signed [DIRECTION_TABLE_W-1:0] direction_sine(
      logic [DIRECTION_TURN_W-1:0] step);
    logic [3:0] index;
    logic [DIRECTION_TABLE_W-2:0] value;
    index = step[DIRECTION_TURN_W-2] ? 4'd15 - step[3:0] + 4'd1 : step[3:0];
    // Quarter-wave table of 127 sin(k pi / 32)
    case (step[DIRECTION_TURN_W-2] && step[3:0] == '0 ? 5'd16 : {1'b0, index})
      5'd0: value = 7'd0;
      5'd1: value = 7'd12;
      5'd2: value = 7'd25;
      5'd3: value = 7'd37;
      5'd4: value = 7'd49;
      5'd5: value = 7'd60;
      5'd6: value = 7'd71;
      5'd7: value = 7'd81;
      5'd8: value = 7'd90;
      5'd9: value = 7'd98;
      5'd10: value = 7'd106;
      5'd11: value = 7'd112;
      5'd12: value = 7'd117;
      5'd13: value = 7'd122;
      5'd14: value = 7'd125;
      5'd15: value = 7'd126;
      default: value = 7'd127;
    endcase
    return step[DIRECTION_TURN_W-1] ? -$signed({1'b0, value}) : $signed({1'b0, value});
  endfunction


  // Right shift that reduces a direction to width bits per rail
  function automatic logic [3:0] direction_shift(logic signed [CORDIC_W-1:0] re,
                                                 logic signed [CORDIC_W-1:0] im, int width);
    logic [CORDIC_W-2:0] magnitude;
    logic [3:0] lead;
    magnitude = (CORDIC_W - 1)'(re ^ {CORDIC_W{re[CORDIC_W-1]}}) |
        (CORDIC_W - 1)'(im ^ {CORDIC_W{im[CORDIC_W-1]}});
    lead = '0;
    for (int b = 0; b < CORDIC_W - 1; b++) begin
      if (magnitude[b]) lead = 4'(b);
    end
    return (lead > 4'(width - 2)) ? lead - 4'(width - 2) : '0;
  endfunction

endpackage
