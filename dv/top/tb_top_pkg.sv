// Top-level testbench package

package tb_top_pkg;

  // Port widths
  localparam int SAMPLE_BITS = 12;
  localparam int APB_ADDR_BITS = 12;
  localparam int APB_DATA_BITS = 32;
  localparam int STREAM_BITS = 64;
  localparam int KEEP_BITS = 8;
  localparam int SAMPLE_MAX = 2047;
  localparam int SAMPLE_MIN = -2048;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_UPDATE = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_NUDGE = 12'h018;
  localparam logic [11:0] REG_CFG_ERROR = 12'h01C;
  localparam logic [11:0] REG_AGC_GAIN = 12'h020;
  localparam logic [11:0] REG_POWER = 12'h024;
  localparam logic [11:0] REG_FREQ = 12'h028;
  localparam logic [11:0] REG_DISC = 12'h02C;
  localparam logic [11:0] REG_BURST_SEQ = 12'h030;
  localparam logic [11:0] REG_MODE = 12'h040;
  localparam logic [11:0] REG_SF = 12'h044;
  localparam logic [11:0] REG_CODE_PERIOD = 12'h048;
  localparam logic [11:0] REG_LFSR_DEGREE = 12'h04C;
  localparam logic [11:0] REG_LFSR_A_POLY = 12'h050;
  localparam logic [11:0] REG_LFSR_A_FILL = 12'h054;
  localparam logic [11:0] REG_LFSR_B_POLY = 12'h058;
  localparam logic [11:0] REG_LFSR_B_FILL = 12'h05C;
  localparam logic [11:0] REG_FRONTEND = 12'h060;
  localparam logic [11:0] REG_SEARCH_CENTRE = 12'h064;
  localparam logic [11:0] REG_FLL = 12'h068;
  localparam logic [11:0] REG_AFC = 12'h070;
  localparam logic [11:0] REG_ACQ = 12'h074;
  localparam logic [11:0] REG_ACQ_SCALE = 12'h078;
  localparam logic [11:0] REG_SLIP = 12'h07C;
  localparam logic [11:0] REG_LEVEL_1 = 12'h080;
  localparam logic [11:0] REG_PATH = 12'h0A0;
  localparam logic [11:0] REG_REACQ = 12'h0A4;
  localparam logic [11:0] REG_FINGER = 12'h0A8;
  localparam logic [11:0] REG_DUMP = 12'h0AC;
  localparam logic [11:0] REG_LOCK = 12'h0B0;
  localparam logic [11:0] REG_SYMBOL = 12'h0B4;
  localparam logic [11:0] REG_UW = 12'h0B8;
  localparam logic [11:0] REG_DATA_SYMBOLS = 12'h0BC;
  localparam logic [11:0] REG_UW_PATTERN_0 = 12'h0C0;
  localparam logic [11:0] REG_STAT_HANDOFFS = 12'h100;
  localparam logic [11:0] REG_STAT_FALSE_ALARMS = 12'h104;
  localparam logic [11:0] REG_STAT_UW_MISSES = 12'h108;
  localparam logic [11:0] REG_STAT_LOCK_LOSSES = 12'h10C;
  localparam logic [11:0] REG_STAT_REACQS = 12'h110;
  localparam logic [11:0] REG_STAT_BURSTS_DONE = 12'h114;
  localparam logic [11:0] REG_STAT_BURSTS_TRUNC = 12'h118;
  localparam logic [11:0] REG_STAT_SYMBOLS = 12'h11C;
  localparam logic [11:0] REG_STAT_DROPPED_WORDS = 12'h120;
  localparam logic [11:0] REG_STAT_LOST_BURSTS = 12'h124;
  localparam logic [11:0] REG_RRC_COEF_0 = 12'h180;
  localparam logic [11:0] REG_CODE = 12'h800;

  localparam logic [31:0] ID_VALUE = 32'h534E_4601;
  localparam int CODE_WORDS = 128;
  localparam int FIFO_WORDS = 1024;
  localparam int REPORT_WORDS = 5;
  localparam int FINGERS = 4;

  // Latest restart of the search after the last sample of a burst's last data symbol, in input
  // samples and cycles
  localparam int GUARD_SAMPLES = 24;
  localparam int GUARD_CYCLES = 104;

  // Field positions
  localparam int CTRL_ENABLE = 0;
  localparam int UPDATE_REQUEST = 0;
  localparam int UPDATE_CANCEL = 1;
  localparam int UPDATE_STATS_CLEAR = 2;
  localparam int STATUS_UPDATE_PENDING = 3;
  localparam int STATUS_IN_BURST = 4;
  localparam int IRQ_BURST_DONE = 0;
  localparam int IRQ_UW_MISS = 1;
  localparam int IRQ_TRUNCATED = 2;
  localparam int IRQ_LOST_BURST = 3;
  localparam int IRQ_CFG_ERROR = 4;
  localparam int IRQ_OVERFLOW = 5;
  localparam int IRQ_HANDOFF = 7;

  // Channel states
  typedef enum int {
    STATE_IDLE    = 0,
    STATE_SEARCH  = 1,
    STATE_VERIFY  = 2,
    STATE_HANDOFF = 3,
    STATE_TRACK   = 4,
    STATE_REACQ   = 5
  } channel_state_e;

  // Report status and truncation codes
  typedef enum int {
    REPORT_COMPLETE  = 0,
    REPORT_UW_MISS   = 1,
    REPORT_TRUNCATED = 2,
    REPORT_LOST      = 3
  } report_status_e;

  typedef enum int {
    TRUNC_NONE     = 0,
    TRUNC_OVERFLOW = 1,
    TRUNC_REACQ    = 2,
    TRUNC_ABORT    = 3,
    TRUNC_LOST     = 4
  } trunc_code_e;

  // Stream word as seen by the sink
  typedef struct {
    logic [STREAM_BITS-1:0] data;
    logic [KEEP_BITS-1:0]   keep;
    logic                   last;
    logic                   user;
    longint                 cycle;
  } stream_word_t;

  // Legality rule numbers
  localparam int RULE_SF = 1;
  localparam int RULE_PERIOD = 2;
  localparam int RULE_DEGREE = 3;
  localparam int RULE_SEGMENTS = 4;
  localparam int RULE_WINDOW = 5;
  localparam int RULE_LEVELS = 6;
  localparam int RULE_DWELLS = 7;
  localparam int RULE_EL_OFFSET = 8;
  localparam int RULE_UW_LENGTH = 9;
  localparam int RULE_DATA_SYMBOLS = 10;
  localparam int RULE_IN_SHIFT = 17;
  localparam int RULE_SLIP = 18;

  localparam real PI = 3.14159265358979323846;

  `include "tb_log.svh"
  `include "tb_settings.svh"
  `include "tb_code.svh"
  `include "tb_burst.svh"
  `include "tb_transmitter.svh"
  `include "tb_channel.svh"
  `include "tb_front_end.svh"
  `include "tb_apb_host.svh"
  `include "tb_axis_sink.svh"
  `include "tb_registers.svh"
  `include "tb_scoreboard.svh"
  `include "tb_random.svh"
  `include "tb_coverage.svh"

endpackage
