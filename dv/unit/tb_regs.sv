// Register unit testbench

module tb_regs;
  import snf_pkg::*;

  localparam int MAX_REPORTS = 30;
  localparam int APPLY_WAIT = 3;

  typedef enum int {
    KIND_RO,
    KIND_RW,
    KIND_SH,
    KIND_W1C,
    KIND_CMD,
    KIND_WO
  } kind_e;

  typedef struct {
    logic [11:0] addr;
    kind_e       kind;
    logic [31:0] mask;
    logic [31:0] reset;
    bit          reset_known;
    string       name;
  } reg_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  // Device under test
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic           [ APB_ADDR_W-1:0] paddr;
  logic           [ APB_DATA_W-1:0] pwdata;
  logic           [            3:0] pstrb;
  logic           [            2:0] pprot;
  logic           [ APB_DATA_W-1:0] prdata;
  logic                             pready;
  logic                             pslverr;
  cfg_t                             cfg;
  logic                             cfg_update;
  ctrl_t                            ctrl;
  code_write_t                      code_write;
  channel_state_e                   state;
  finger_status_t [NUM_FINGERS-1:0] finger_status;
  logic           [     GAIN_W-1:0] agc_gain;
  logic           [    POWER_W-1:0] power;
  logic           [     FREQ_W-1:0] freq;
  logic           [      SEQ_W-1:0] burst_seq;
  dwell_event_t                     dwell_event;
  burst_event_t                     burst_event;
  out_event_t                       out_event;
  logic                             irq;

  snf_regs u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_cfg          (cfg),
      .o_cfg_update   (cfg_update),
      .o_ctrl         (ctrl),
      .o_code_write   (code_write),
      .i_state        (state),
      .i_finger_status(finger_status),
      .i_agc_gain     (agc_gain),
      .i_power        (power),
      .i_freq         (freq),
      .i_burst_seq    (burst_seq),
      .i_dwell_event  (dwell_event),
      .i_burst_event  (burst_event),
      .i_out_event    (out_event),
      .o_irq          (irq)
  );

  // Bookkeeping
  bit          started;
  string       test_name;
  longint      cycle;
  longint      watchdog_limit;
  int unsigned checks;
  int unsigned errors;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog, %0d cycles", cycle);
      $finish;
    end
  end

  // Register map
  reg_t regs[$];

  localparam logic [15:0] RRC_RESET_TABLE[17] = '{
      16'd51,
      -16'd64,
      16'd4,
      16'd61,
      -16'd96,
      16'd45,
      16'd123,
      -16'd190,
      16'd33,
      16'd157,
      -16'd417,
      16'd419,
      16'd935,
      -16'd2213,
      -16'd1387,
      16'd9952,
      16'd17942
  };

  function automatic void add(logic [11:0] addr, kind_e kind, logic [31:0] mask, logic [31:0] reset,
                              string name, bit reset_known = 1);
    reg_t r;
    r.addr = addr;
    r.kind = kind;
    r.mask = mask;
    r.reset = reset;
    r.reset_known = reset_known;
    r.name = name;
    regs.push_back(r);
  endfunction

  function automatic void build_map();
    add(12'h000, KIND_RO, 32'hFFFF_FFFF, 32'h534E_4601, "ID");
    add(12'h004, KIND_RW, 32'h0000_0003, 32'h0, "CTRL");
    add(12'h008, KIND_CMD, 32'h0000_0001, 32'h0, "UPDATE");
    add(12'h00C, KIND_RO, 32'h0000_FF1F, 32'h0, "STATUS");
    add(12'h010, KIND_W1C, 32'h0000_00FF, 32'h0, "IRQ_STATUS");
    add(12'h014, KIND_RW, 32'h0000_00FF, 32'h0, "IRQ_ENABLE");
    add(12'h018, KIND_WO, 32'h0, 32'h0, "NUDGE");
    add(12'h01C, KIND_RO, 32'h0000_00FF, 32'h0, "CFG_ERROR");
    add(12'h020, KIND_RO, 32'h0000_FFFF, 32'h0, "AGC_GAIN");
    add(12'h024, KIND_RO, 32'hFFFF_FFFF, 32'h0, "POWER");
    add(12'h028, KIND_RO, 32'hFFFF_FFFF, 32'h0, "FREQ");
    add(12'h02C, KIND_RO, 32'hFFFF_FFFF, 32'h0, "DISC");
    add(12'h030, KIND_RO, 32'hFFFF_FFFF, 32'h0, "BURST_SEQ");
    add(12'h040, KIND_SH, 32'h0000_000F, 32'h0, "MODE");
    add(12'h044, KIND_SH, 32'h0001_FFFF, 32'd16, "SF");
    add(12'h048, KIND_SH, 32'h00FF_FFFF, 32'd1023, "CODE_PERIOD");
    add(12'h04C, KIND_SH, 32'h0000_001F, 32'd10, "LFSR_DEGREE");
    add(12'h050, KIND_SH, 32'h00FF_FFFF, 32'h0000_0009, "LFSR_A_POLY");
    add(12'h054, KIND_SH, 32'h00FF_FFFF, 32'h0000_03FF, "LFSR_A_FILL");
    add(12'h058, KIND_SH, 32'h00FF_FFFF, 32'h0000_034D, "LFSR_B_POLY");
    add(12'h05C, KIND_SH, 32'h00FF_FFFF, 32'h0000_03FF, "LFSR_B_FILL");
    add(12'h060, KIND_SH, 32'hFFFF_0F0F, 32'h0400_040A, "FRONTEND");
    add(12'h064, KIND_SH, 32'hFFFF_FFFF, 32'h0, "SEARCH_CENTRE");
    add(12'h068, KIND_SH, 32'hFFFF_FF1F, 32'h0040_0602, "FLL");
    add(12'h070, KIND_SH, 32'h0000_1F0F, 32'h0000_0705, "AFC");
    add(12'h074, KIND_SH, 32'h0F0F_FF1F, 32'h0401_0010, "ACQ");
    add(12'h078, KIND_SH, 32'h0000_0F1F, 32'h0000_0108, "ACQ_SCALE");
    add(12'h07C, KIND_SH, 32'hFFFF_FFFF, 32'h0, "SLIP");
    for (int l = 1; l <= NUM_LEVELS; l++) begin
      add(12'h080 + 12'(4 * (l - 1)), KIND_SH, 32'hFFFF_03FF, 32'h0800_0001, $sformatf(
          "LEVEL_%0d", l));
    end
    add(12'h0A0, KIND_SH, 32'h3F3F_FFFF, 32'h2020_0A00, "PATH");
    add(12'h0A4, KIND_SH, 32'h0000_FFFF, 32'd64, "REACQ");
    add(12'h0A8, KIND_SH, 32'hFF1F_1F3F, 32'h100A_0420, "FINGER");
    add(12'h0AC, KIND_SH, 32'h0001_FFFF, 32'd64, "DUMP");
    add(12'h0B0, KIND_SH, 32'hFFFF_00FF, 32'h01F2_0004, "LOCK");
    add(12'h0B4, KIND_SH, 32'h000F_3F0F, 32'h0004_0104, "SYMBOL");
    add(12'h0B8, KIND_SH, 32'hFFFF_7F7F, 32'h0100_0220, "UW");
    add(12'h0BC, KIND_SH, 32'h000F_FFFF, 32'd256, "DATA_SYMBOLS");
    for (int w = 0; w < 4; w++) begin
      add(12'h0C0 + 12'(4 * w), KIND_SH, 32'hFFFF_FFFF, 32'h0, $sformatf("UW_PATTERN_%0d", w));
    end
    for (int s = 0; s < NUM_STATS; s++) begin
      add(12'h100 + 12'(4 * s), KIND_RO, 32'hFFFF_FFFF, 32'h0, $sformatf("STAT_%0d", s));
    end
    // The coefficient reset values are given in the frontend section, not here
    // Reset coefficients from the frontend section's table
    for (int k = 0; k < RRC_COEFS; k++) begin
      add(12'h180 + 12'(4 * k), KIND_SH, 32'h0000_FFFF, {16'h0, RRC_RESET_TABLE[k]}, $sformatf(
          "RRC_COEF_%0d", k));
    end
  endfunction

  function automatic int find(logic [11:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return i;
    return -1;
  endfunction

  // Unmapped addresses, including the gaps inside the configuration range
  logic [11:0] unmapped[] = '{
      12'h034,
      12'h038,
      12'h03C,
      12'h06C,
      12'h0D0,
      12'h0FC,
      12'h128,
      12'h17C,
      12'h1C4,
      12'h400,
      12'h7FC,
      12'hA00,
      12'hFFC
  };

  // Status inputs and events
  task automatic clear_inputs();
    state = CH_IDLE;
    finger_status = '0;
    agc_gain = '0;
    power = '0;
    freq = '0;
    burst_seq = '0;
    dwell_event = '0;
    burst_event = '0;
    out_event = '0;
  endtask

  // End the event pulses, leaving the burst level
  task automatic end_events();
    dwell_event = '0;
    burst_event.start = 1'b0;
    burst_event.uw_found = 1'b0;
    burst_event.uw_miss = 1'b0;
    burst_event.complete = 1'b0;
    burst_event.truncated = 1'b0;
    burst_event.aborted = 1'b0;
    out_event = '0;
  endtask

  // Events driven in the first access cycle of the next transfer
  dwell_event_t access_dwell;
  burst_event_t access_burst;
  out_event_t   access_out;

  // APB4 master process, one transfer at a time, waiting through PREADY low.
  // Tests queue transfers and wait, which keeps the bench quick to compile.
  typedef struct {
    bit           write;
    logic [11:0]  addr;
    logic [31:0]  data;
    logic [3:0]   strb;
    dwell_event_t dwell;
    burst_event_t burst;
    out_event_t   out;
  } transfer_t;

  transfer_t        transfers      [$];
  int               transfers_done;
  logic      [31:0] transfer_rdata;
  bit               transfer_err;

  initial begin
    transfers_done = 0;
    forever begin
      transfer_t t;
      @(negedge clk);
      if (transfers.size() == 0) continue;
      t       = transfers.pop_front();
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = t.write;
      paddr   = t.addr;
      pwdata  = t.data;
      pstrb   = t.write ? t.strb : 4'h0;
      pprot   = 3'($urandom);
      @(negedge clk);
      penable = 1'b1;
      dwell_event = t.dwell;
      burst_event.start = t.burst.start;
      burst_event.uw_found = t.burst.uw_found;
      burst_event.uw_miss = t.burst.uw_miss;
      burst_event.complete = t.burst.complete;
      burst_event.truncated = t.burst.truncated;
      burst_event.aborted = t.burst.aborted;
      out_event = t.out;
      #1;
      while (!pready) begin
        @(negedge clk);
        end_events();
        #1;
      end
      transfer_rdata = prdata;
      transfer_err   = pslverr;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      end_events();
      transfers_done++;
    end
  end

  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata, output bit err);
    transfer_t t;
    int        id;
    t.write = write;
    t.addr = addr;
    t.data = data;
    t.strb = strb;
    t.dwell = access_dwell;
    t.burst = access_burst;
    t.out = access_out;
    access_dwell = '0;
    access_burst = '0;
    access_out = '0;
    id = transfers_done + transfers.size() + 1;
    transfers.push_back(t);
    wait (transfers_done >= id);
    rdata = transfer_rdata;
    err   = transfer_err;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           bit expect_err = 0);
    logic [31:0] rdata;
    bit          err;
    apb(1, addr, data, strb, rdata, err);
    check(
        err == expect_err, $sformatf(
        "write %03h = %08h strobes %b: PSLVERR %0b, expected %0b", addr, data, strb, err, expect_err
        ));
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    apb(0, addr, '0, '0, data, err);
    check(err == expect_err, $sformatf("read %03h: PSLVERR %0b, expected %0b", addr, err, expect_err
          ));
    check(!$isunknown(data), $sformatf("read %03h: X in PRDATA", addr));
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] value, string what = "");
    logic [31:0] data;
    read_reg(addr, data);
    check(data == value, $sformatf("read %03h = %08h, expected %08h %s", addr, data, value, what));
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse(dwell_event_t dwell, burst_event_t burst, out_event_t out);
    @(negedge clk);
    dwell_event = dwell;
    burst_event.start = burst.start;
    burst_event.uw_found = burst.uw_found;
    burst_event.uw_miss = burst.uw_miss;
    burst_event.complete = burst.complete;
    burst_event.truncated = burst.truncated;
    burst_event.aborted = burst.aborted;
    out_event = out;
    @(negedge clk);
    dwell_event = '0;
    burst_event.start = 1'b0;
    burst_event.uw_found = 1'b0;
    burst_event.uw_miss = 1'b0;
    burst_event.complete = 1'b0;
    burst_event.truncated = 1'b0;
    burst_event.aborted = 1'b0;
    out_event = '0;
  endtask

  task automatic boundary();
    dwell_event_t d;
    d = '0;
    d.boundary = 1'b1;
    pulse(d, '0, '0);
  endtask

  // Expected shadow and active sets, by register address
  logic [31:0] shadow[logic [11:0]];
  logic [31:0] active[logic [11:0]];

  function automatic cfg_t cfg_from(logic [31:0] r[logic [11:0]]);
    cfg_t c;
    c = '0;
    c.dqpsk = r[12'h040][0];
    c.stored_code = r[12'h040][1];
    c.triggered = r[12'h040][2];
    c.dot_disc = r[12'h040][3];
    c.sf = r[12'h044][16:0];
    c.code_period = r[12'h048][23:0];
    c.lfsr_degree = r[12'h04C][4:0];
    c.lfsr_a_poly = r[12'h050][23:0];
    c.lfsr_a_fill = r[12'h054][23:0];
    c.lfsr_b_poly = r[12'h058][23:0];
    c.lfsr_b_fill = r[12'h05C][23:0];
    c.dc_shift = r[12'h060][3:0];
    c.agc_shift = r[12'h060][11:8];
    c.agc_target = r[12'h060][31:16];
    c.search_centre = r[12'h064];
    c.fll_k1 = r[12'h068][4:0];
    c.fll_k2 = r[12'h068][12:8];
    c.fll_dumps = r[12'h068][31:16];
    c.fll_steps = r[12'h068][15:13];
    c.afc_avg_shift = r[12'h070][3:0];
    c.afc_gain = r[12'h070][12:8];
    c.acq_segments = r[12'h074][4:0];
    c.acq_window = r[12'h074][19:8];
    c.acq_in_shift = r[12'h074][27:24];
    c.acq_mag_shift = r[12'h078][4:0];
    c.acq_levels = r[12'h078][11:8];
    c.acq_slip = r[12'h07C];
    for (int l = 0; l < NUM_LEVELS; l++) begin
      c.level[l].dwells = r[12'h080+12'(4*l)][9:0];
      c.level[l].thresh = r[12'h080+12'(4*l)][31:16];
    end
    c.path_thresh = r[12'h0A0][15:0];
    c.path_window = r[12'h0A0][21:16];
    c.reacq_window = r[12'h0A0][29:24];
    c.reacq_timeout = r[12'h0A4][15:0];
    c.el_offset = r[12'h0A8][5:0];
    c.dll_k1 = r[12'h0A8][12:8];
    c.dll_k2 = r[12'h0A8][20:16];
    c.lock_max = r[12'h0A8][31:24];
    c.dump_chips = r[12'h0AC][16:0];
    c.lock_dwell = r[12'h0B0][7:0];
    c.lock_thresh = r[12'h0B0][31:16];
    c.stl_shift = r[12'h0B4][3:0];
    c.stl_limit = r[12'h0B4][13:8];
    c.soft_shift = r[12'h0B4][19:16];
    c.uw_len = r[12'h0B8][6:0];
    c.uw_max_err = r[12'h0B8][14:8];
    c.uw_timeout = r[12'h0B8][31:16];
    c.uw_pattern = {r[12'h0CC], r[12'h0C8], r[12'h0C4], r[12'h0C0]};
    c.data_symbols = r[12'h0BC][19:0];
    return c;
  endfunction

  // The coefficient packing in cfg_t is not part of the register map
  function automatic cfg_t without_rrc(cfg_t c);
    cfg_t x;
    x = c;
    x.rrc_coef = '0;
    return x;
  endfunction

  function automatic void reset_sets();
    shadow.delete();
    foreach (regs[i]) if (regs[i].kind == KIND_SH) shadow[regs[i].addr] = regs[i].reset;
    active = shadow;
  endfunction

  // Compare the active configuration in one place, because the wide struct
  // code is large when repeated at every call.
  int   compares_asked;
  int   compares_done;
  bit   active_ok;
  cfg_t active_want;

  initial begin
    compares_asked = 0;
    compares_done  = 0;
    forever begin
      wait (compares_asked > compares_done);
      active_want = cfg_from(active);
      active_ok   = (without_rrc(cfg) == without_rrc(active_want));
      if (!active_ok) begin
        $display("  sf %0d/%0d period %0d/%0d data %0d/%0d uw_len %0d/%0d window %0d/%0d", cfg.sf,
                 active_want.sf, cfg.code_period, active_want.code_period, cfg.data_symbols,
                 active_want.data_symbols, cfg.uw_len, active_want.uw_len, cfg.acq_window,
                 active_want.acq_window);
      end
      compares_done++;
    end
  end

  task automatic expect_active(string what);
    compares_asked++;
    wait (compares_done == compares_asked);
    check(active_ok, {"active configuration is not the ", what, " set"});
  endtask

  task automatic write_shadow(logic [11:0] addr, logic [31:0] value);
    int i;
    i = find(addr);
    write_reg(addr, value);
    shadow[addr] = value & regs[i].mask;
  endtask

  task automatic expect_pending(bit pending, string what);
    logic [31:0] data;
    read_reg(REG_STATUS, data);
    check(data[3] == pending, $sformatf("STATUS.UPDATE_PENDING %0b %s", data[3], what));
    read_reg(REG_UPDATE, data);
    check(data == 32'(pending), $sformatf("UPDATE reads %08h %s", data, what));
  endtask

  // Count o_cfg_update pulses
  int cfg_updates;
  always @(posedge clk) if (rst_n && cfg_update) cfg_updates++;

  // Count stored-code writes, those with a strobe set, and keep the last
  int          code_writes;
  int          code_strobed_writes;
  code_write_t last_code_write;
  always @(posedge clk) begin
    if (rst_n && code_write.valid) begin
      code_writes++;
      if (code_write.strb != '0) code_strobed_writes++;
      last_code_write <= code_write;
    end
  end

  // Count nudge cycles and keep the last
  int    nudges;
  ctrl_t last_nudge;
  always @(posedge clk) begin
    if (rst_n && ctrl.nudge_valid) begin
      nudges++;
      last_nudge <= ctrl;
    end
  end

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    clear_inputs();
    access_dwell = '0;
    access_burst = '0;
    access_out   = '0;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    reset_sets();
  endtask

  // Take the shadow set as read, and as active, after a reset. Only the
  // reset_values test compares them with the register map.
  task automatic read_sets();
    logic [31:0] data;
    foreach (regs[i]) begin
      if (regs[i].kind != KIND_SH) continue;
      read_reg(regs[i].addr, data);
      shadow[regs[i].addr] = data & regs[i].mask;
    end
    active = shadow;
  endtask

  // A legal set that differs from the reset set in every register
  task automatic write_random_legal();
    int          uw_length;
    int          levels;
    logic [31:0] mode;
    foreach (regs[i]) begin
      if (regs[i].kind != KIND_SH) continue;
      write_shadow(regs[i].addr, $urandom & regs[i].mask);
    end
    mode = 32'($urandom_range(15)) & 32'hD;
    write_shadow(REG_MODE, mode);
    write_shadow(REG_SF, 32'($urandom_range(65536, 4)));
    write_shadow(REG_CODE_PERIOD, 32'($urandom_range(24'hFF_FFFF, 2)));
    write_shadow(REG_LFSR_DEGREE, 32'($urandom_range(24, 2)));
    write_shadow(REG_ACQ, 32'h0000_0000 | (32'($urandom_range(16, 1))) | (32'(8 * $urandom_range(
                 256, 8)) << 8) | (32'($urandom_range(11)) << 24));
    write_shadow(REG_SLIP, 32'($urandom_range(32'h01FF_FFFE)) - 32'h00FF_FFFF);
    levels = $urandom_range(8, 1);
    if (mode[2]) levels = 1;
    write_shadow(REG_ACQ_SCALE, 32'($urandom_range(31)) | (32'(levels) << 8));
    for (int l = 0; l < NUM_LEVELS; l++) begin
      write_shadow(REG_LEVEL_BASE + 12'(4 * l), 32'($urandom_range(512, 1)) | (32'($urandom_range(
                   16'hFFFF)) << 16));
    end
    write_shadow(REG_FINGER, (shadow[REG_FINGER] & 32'hFFFF_FFC0) | 32'($urandom_range(32, 2)));
    uw_length = $urandom_range(64, 1);
    write_shadow(REG_UW, (shadow[REG_UW] & 32'hFFFF_0000) | 32'(uw_length) | (32'($urandom_range(
                 uw_length)) << 8));
    write_shadow(REG_DATA_SYMBOLS, 32'($urandom_range(20'hF_FFFF, 1)));
    write_shadow(REG_DUMP, 32'($urandom_range(65536, 4)));
    write_shadow(REG_PATH, (shadow[REG_PATH] & 32'hFFC0_FFFF) | (32'($urandom_range(32, 1)) << 16));
    write_shadow(REG_LOCK, (shadow[REG_LOCK] & 32'hFFFF_0000) | 32'($urandom_range(255, 1)));
    write_shadow(REG_FRONTEND, (shadow[REG_FRONTEND] & 32'hFFFF_F0FF) | (32'($urandom_range(15, 2
                 )) << 8));
  endtask

  // Tests
  task automatic test_reset_values();
    logic [31:0] data;
    $display("tb_regs: reset value of every register");
    expect_reg(REG_ID, SNF_ID, "(ID)");
    foreach (regs[i]) begin
      read_reg(regs[i].addr, data);
      if (regs[i].reset_known) begin
        check(data == regs[i].reset, $sformatf(
              "%s reads %08h after reset, expected %08h", regs[i].name, data, regs[i].reset));
      end else begin
        check((data & ~regs[i].mask) == '0, $sformatf(
              "%s reads %08h, bits outside the field", regs[i].name, data));
      end
    end
    for (int a = 0; a < 128; a += 37) expect_reg(12'h800 + 12'(4 * a), 32'h0, "(stored code)");
    expect_active("reset");
    check(ctrl == '0, "controls not 0 after reset");
    check(code_write.valid == 1'b0, "stored-code write after reset");
    check(!irq, "interrupt after reset");

    // Address bits 1:0 are ignored
    expect_reg(12'h001, SNF_ID, "(ID at 0x001)");
    expect_reg(12'h047, 32'd16, "(SF at 0x047)");
  endtask

  task automatic test_strobes();
    logic [31:0] value;
    logic [31:0] bytes;
    $display("tb_regs: read-write and shadow registers with strobes");
    foreach (regs[i]) begin
      if (regs[i].kind != KIND_SH) continue;
      write_reg(regs[i].addr, 32'hFFFF_FFFF);
      expect_reg(regs[i].addr, regs[i].mask, {"(field mask of ", regs[i].name, ")"});
      for (int s = 0; s < 16; s += 1 + int'(regs[i].addr[2])) begin
        value = $urandom;
        bytes = {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
        write_reg(regs[i].addr, 32'h0);
        write_reg(regs[i].addr, value, 4'(s));
        expect_reg(regs[i].addr, value & regs[i].mask & bytes, $sformatf(
                   "(%s with strobes %b)", regs[i].name, 4'(s)));
      end
    end

    // Read-write registers
    write_reg(REG_IRQ_ENABLE, 32'hA5);
    write_reg(REG_IRQ_ENABLE, 32'h5A, 4'b0000);
    expect_reg(REG_IRQ_ENABLE, 32'hA5, "(IRQ_ENABLE with no strobe)");
    write_reg(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_ENABLE, 32'hFF, "(IRQ_ENABLE mask)");
    write_reg(REG_IRQ_ENABLE, 32'h0);
    write_reg(REG_CTRL, 32'h3, 4'b1110);
    expect_reg(REG_CTRL, 32'h0, "(CTRL with byte 0 not strobed)");
    write_reg(REG_CTRL, 32'hFFFF_FFFE);
    expect_reg(REG_CTRL, 32'h2, "(CTRL.AGC_FREEZE)");
    idle(1);
    check(ctrl.agc_freeze && !ctrl.enable, "ctrl.agc_freeze not set by CTRL");
    write_reg(REG_CTRL, 32'h0);

    // Command and W1C registers: an unstrobed byte writes zeros
    write_reg(REG_UPDATE, 32'h1, 4'b1110);
    idle(APPLY_WAIT);
    expect_pending(0, "after a request with byte 0 not strobed");
    check(cfg_updates == 0, "a request with byte 0 not strobed applied a set");
    pulse('0, '{complete: 1'b1, default: 1'b0}, '0);
    write_reg(REG_IRQ_STATUS, 32'hFF, 4'b1110);
    expect_reg(REG_IRQ_STATUS, 32'h1, "(W1C with byte 0 not strobed)");
    write_reg(REG_IRQ_STATUS, 32'h1);
    expect_reg(REG_IRQ_STATUS, 32'h0, "(W1C)");
  endtask

  task automatic test_errors();
    logic [31:0] data;
    $display("tb_regs: PSLVERR cases");

    // Unmapped addresses
    foreach (unmapped[i]) begin
      read_reg(unmapped[i], data, 1);
      write_reg(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1);
    end

    // Read-only registers keep their value
    foreach (regs[i]) begin
      if (regs[i].kind != KIND_RO) continue;
      write_reg(regs[i].addr, 32'h5A5A_5A5A, 4'hF, 1);
      if (regs[i].reset_known) expect_reg(regs[i].addr, regs[i].reset, {"(", regs[i].name, ")"});
    end

    // Write-only locations read 0 without an error
    write_reg(REG_CODE_BASE + 12'h10, 32'hDEAD_BEEF);
    expect_reg(REG_CODE_BASE + 12'h10, 32'h0, "(stored code reads 0)");
    expect_reg(REG_NUDGE, 32'h0, "(NUDGE reads 0)");

    // Stored code while enabled
    write_reg(REG_CTRL, 32'h1);
    idle(2);
    code_writes = 0;
    write_reg(REG_CODE_BASE, 32'h1234_5678, 4'hF, 1);
    write_reg(REG_CODE_BASE + 12'h4, 32'h9ABC_DEF0, 4'hF, 1);
    idle(3);
    check(code_writes == 0, "stored-code write while enabled reached the memory");

    // Shadow write while an update is pending
    write_shadow(REG_SF, 32'd64);
    write_reg(REG_UPDATE, 32'h1);
    expect_pending(1, "after a legal request while enabled");
    write_reg(REG_SF, 32'd128, 4'hF, 1);
    write_reg(REG_DATA_SYMBOLS, 32'd99, 4'hF, 1);
    write_reg(REG_UW_PATTERN_BASE, 32'd99, 4'hF, 1);
    write_reg(REG_RRC_BASE, 32'd99, 4'hF, 1);
    expect_reg(REG_SF, 32'd64, "(shadow SF after a refused write)");
    expect_reg(REG_DATA_SYMBOLS, 32'd256, "(shadow DATA_SYMBOLS after a refused write)");
    expect_reg(REG_UW_PATTERN_BASE, 32'd0, "(shadow UW_PATTERN_0 after a refused write)");
    boundary();
    idle(APPLY_WAIT);
    active = shadow;
    expect_active("pending");
    write_shadow(REG_SF, 32'd128);
    expect_reg(REG_SF, 32'd128, "(shadow write after the update)");
    write_reg(REG_CTRL, 32'h0);
  endtask

  task automatic test_update_boundary();
    int updates;
    $display("tb_regs: update applied only at a boundary while enabled");
    write_reg(REG_CTRL, 32'h1);
    idle(2);
    check(ctrl.enable, "ctrl.enable not set by CTRL");
    for (int round = 0; round < 4; round++) begin
      write_random_legal();
      updates = cfg_updates;
      write_reg(REG_UPDATE, 32'h1);
      idle(20 + $urandom_range(30));
      expect_pending(1, "before the boundary");
      check(cfg_updates == updates, "set applied before the boundary");
      expect_active("old");
      foreach (shadow[a]) begin
        logic [31:0] data;
        read_reg(a, data);
        check((data & regs[find(a)].mask) == shadow[a], $sformatf(
              "shadow %03h reads %08h while pending, expected %08h", a, data, shadow[a]));
      end
      boundary();
      idle(APPLY_WAIT);
      active = shadow;
      expect_active("requested");
      expect_pending(0, "after the boundary");
      check(cfg_updates == updates + 1, $sformatf(
            "%0d configuration updates at one boundary", cfg_updates - updates));
      boundary();
      idle(APPLY_WAIT);
      check(cfg_updates == updates + 1, "second boundary applied a set again");
    end
    write_reg(REG_CTRL, 32'h0);
  endtask

  task automatic test_update_disabled();
    int updates;
    $display("tb_regs: update applied at once while disabled");
    for (int round = 0; round < 3; round++) begin
      write_random_legal();
      updates = cfg_updates;
      write_reg(REG_UPDATE, 32'h1);
      idle(APPLY_WAIT);
      active = shadow;
      expect_active("requested");
      expect_pending(0, "after the update while disabled");
      check(cfg_updates == updates + 1, "no configuration update while disabled");
    end

    // Clear the enable while a set is pending
    write_reg(REG_CTRL, 32'h1);
    write_shadow(REG_DATA_SYMBOLS, 32'd4321);
    write_reg(REG_UPDATE, 32'h1);
    idle(10);
    expect_pending(1, "while enabled");
    write_reg(REG_CTRL, 32'h0);
    idle(APPLY_WAIT);
    active = shadow;
    expect_active("pending");
    expect_pending(0, "after the enable was cleared");
  endtask

  // One legality case: a field value and the rule it breaks (0 for legal)
  task automatic try_field(logic [11:0] addr, logic [31:0] value, int rule, string what);
    logic [31:0] code;
    logic [31:0] irq_status;
    logic [31:0] saved;
    int          updates;
    saved = shadow[addr];
    read_reg(REG_CFG_ERROR, code);
    write_shadow(addr, value);
    updates = cfg_updates;
    write_reg(REG_UPDATE, 32'h1);
    idle(APPLY_WAIT);
    read_reg(REG_IRQ_STATUS, irq_status);
    if (rule == 0) begin
      active = shadow;
      check(irq_status[IRQ_CFG_ERROR] == 1'b0, {"legal set raised CFG_ERROR: ", what});
      expect_reg(REG_CFG_ERROR, code, {"(legal set kept CFG_ERROR: ", what, ")"});
      check(cfg_updates == updates + 1, {"legal set not applied: ", what});
    end else begin
      check(irq_status[IRQ_CFG_ERROR] == 1'b1, {"illegal set did not raise CFG_ERROR: ", what});
      check(irq == 1'b1, {"no interrupt for CFG_ERROR: ", what});
      expect_reg(REG_CFG_ERROR, 32'(rule), {"(rule of ", what, ")"});
      check(cfg_updates == updates, {"illegal set applied: ", what});
      write_reg(REG_IRQ_STATUS, 32'(1 << IRQ_CFG_ERROR));
      check(irq == 1'b0, {"interrupt stays after W1C: ", what});
    end
    expect_pending(0, {"after ", what});
    expect_active("legal");
    write_shadow(addr, saved);
  endtask

  typedef struct {
    bit          attempt;
    logic [11:0] addr;
    logic [31:0] value;
    int          rule;
    string       what;
  } legality_step_t;

  // Shadow writes, and requests that break the numbered rule (0 for legal)
  legality_step_t legality_steps[] = '{
      '{1'b1, REG_SF, 32'd3, 1, "SF 3"},
      '{1'b1, REG_SF, 32'd4, 0, "SF 4"},
      '{1'b1, REG_SF, 32'd65536, 0, "SF 65536"},
      '{1'b1, REG_SF, 32'd65537, 1, "SF 65537"},
      '{1'b1, REG_SF, 32'd0, 1, "SF 0"},
      '{1'b1, REG_CODE_PERIOD, 32'd0, 2, "period 0"},
      '{1'b1, REG_CODE_PERIOD, 32'd1, 2, "period 1"},
      '{1'b1, REG_CODE_PERIOD, 32'd2, 0, "period 2"},
      '{1'b1, REG_CODE_PERIOD, 32'hFF_FFFF, 0, "period 2^24-1"},
      '{1'b0, REG_MODE, 32'h2, 0, ""},
      '{1'b1, REG_CODE_PERIOD, 32'd4097, 2, "period 4097, stored code"},
      '{1'b1, REG_CODE_PERIOD, 32'd4096, 0, "period 4096, stored code"},
      '{1'b0, REG_MODE, 32'h0, 0, ""},
      '{1'b1, REG_LFSR_DEGREE, 32'd1, 3, "degree 1"},
      '{1'b1, REG_LFSR_DEGREE, 32'd2, 0, "degree 2"},
      '{1'b1, REG_LFSR_DEGREE, 32'd24, 0, "degree 24"},
      '{1'b1, REG_LFSR_DEGREE, 32'd25, 3, "degree 25"},
      '{1'b1, REG_ACQ, 32'h0401_0000, 4, "segments 0"},
      '{1'b1, REG_ACQ, 32'h0401_0011, 4, "segments 17"},
      '{1'b1, REG_ACQ, 32'h0401_0001, 0, "segments 1"},
      '{1'b1, REG_ACQ, 32'h0400_3810, 5, "window 56"},
      '{1'b1, REG_ACQ, 32'h0400_4010, 0, "window 64"},
      '{1'b1, REG_ACQ, 32'h0400_6410, 5, "window 100"},
      '{1'b1, REG_ACQ, 32'h0408_0010, 0, "window 2048"},
      '{1'b1, REG_ACQ, 32'h0408_0810, 5, "window 2056"},
      '{1'b1, REG_ACQ_SCALE, 32'h0000_0008, 6, "levels 0"},
      '{1'b1, REG_ACQ_SCALE, 32'h0000_0908, 6, "levels 9"},
      '{1'b1, REG_ACQ_SCALE, 32'h0000_0808, 0, "levels 8"},
      '{1'b0, REG_ACQ_SCALE, 32'h0000_0208, 0, ""},
      '{1'b1, REG_MODE, 32'h4, 0, "triggered search with L 2"},
      '{1'b1, REG_MODE, 32'h0, 0, "periodic search with L 2"},
      '{1'b1, REG_LEVEL_BASE + 12'h4, 32'h0800_0000, 7, "level 2 dwells 0, L 2"},
      '{1'b1, REG_LEVEL_BASE + 12'h4, 32'h0800_0201, 7, "level 2 dwells 513, L 2"},
      '{1'b1, REG_LEVEL_BASE + 12'h4, 32'h0800_0200, 0, "level 2 dwells 512, L 2"},
      '{1'b1, REG_LEVEL_BASE + 12'h8, 32'h0800_0000, 0, "level 3 dwells 0, L 2"},
      '{1'b1, REG_LEVEL_BASE, 32'h0800_0000, 7, "level 1 dwells 0"},
      '{1'b0, REG_ACQ_SCALE, 32'h0000_0108, 0, ""},
      '{1'b1, REG_MODE, 32'h4, 0, "triggered search with L 1"},
      '{1'b1, REG_FINGER, 32'h100A_0401, 8, "EL offset 1"},
      '{1'b1, REG_FINGER, 32'h100A_0421, 8, "EL offset 33"},
      '{1'b1, REG_FINGER, 32'h100A_0402, 0, "EL offset 2"},
      '{1'b1, REG_UW, 32'h0100_0200, 9, "UW length 0"},
      '{1'b1, REG_UW, 32'h0100_0241, 9, "UW length 65"},
      '{1'b1, REG_UW, 32'h0100_0240, 0, "UW length 64"},
      '{1'b1, REG_DATA_SYMBOLS, 32'd0, 10, "data symbols 0"},
      '{1'b1, REG_DATA_SYMBOLS, 32'hF_FFFF, 0, "data symbols 2^20-1"},
      '{1'b1, REG_DUMP, 32'd3, 11, "dump 3"},
      '{1'b1, REG_DUMP, 32'd65537, 11, "dump 65537"},
      '{1'b1, REG_DUMP, 32'd65536, 0, "dump 65536"},
      '{1'b1, REG_PATH, 32'h2000_0400, 12, "path window 0"},
      '{1'b1, REG_PATH, 32'h2021_0400, 12, "path window 33"},
      '{1'b1, REG_PATH, 32'h2001_0400, 0, "path window 1"},
      '{1'b1, REG_UW, 32'h0100_2120, 13, "max errors 33 of 32 DBPSK bits"},
      '{1'b1, REG_UW, 32'h0100_2020, 0, "max errors 32 of 32 DBPSK bits"},
      '{1'b0, REG_MODE, 32'h1, 0, ""},
      '{1'b1, REG_UW, 32'h0100_4020, 0, "max errors 64 of 64 DQPSK bits"},
      '{1'b1, REG_UW, 32'h0100_4120, 13, "max errors 65 of 64 DQPSK bits"},
      '{1'b0, REG_MODE, 32'h0, 0, ""},
      '{1'b1, REG_LOCK, 32'h0100_0000, 14, "lock dwell 0"},
      '{1'b1, REG_LOCK, 32'h0100_00FF, 0, "lock dwell 255"},
      '{1'b0, REG_LOCK, 32'h0100_0000, 0, ""},
      '{1'b0, REG_LFSR_DEGREE, 32'd1, 0, ""},
      '{1'b1, REG_SF, 32'd2, 1, "SF 2 with degree 1 and lock dwell 0"},
      '{1'b1, REG_SF, 32'd16, 3, "degree 1 and lock dwell 0"},
      '{1'b0, REG_LFSR_DEGREE, 32'd10, 0, ""},
      '{1'b1, REG_SF, 32'd16, 14, "lock dwell 0 alone"},
      '{1'b0, REG_LOCK, 32'h0100_0004, 0, ""},
      '{1'b1, REG_FRONTEND, 32'h0400_000A, 15, "AGC shift 0"},
      '{1'b1, REG_FRONTEND, 32'h0400_010A, 15, "AGC shift 1"},
      '{1'b1, REG_FRONTEND, 32'h0400_020A, 0, "AGC shift 2"},
      '{1'b1, REG_FRONTEND, 32'h0400_0F0A, 0, "AGC shift 15"},
      '{1'b0, REG_LOCK, 32'h0100_0000, 0, ""},
      '{1'b1, REG_FRONTEND, 32'h0400_010A, 14, "AGC shift 1 and lock dwell 0"},
      '{1'b0, REG_LOCK, 32'h0100_0004, 0, ""},
      '{1'b1, REG_FRONTEND, 32'h0400_040A, 0, "AGC shift 4"},
      '{1'b1, REG_ACQ, 32'h0B01_0010, 0, "IN_SHIFT 11"},
      '{1'b1, REG_ACQ, 32'h0C01_0010, 17, "IN_SHIFT 12"},
      '{1'b1, REG_ACQ, 32'h0F01_0010, 17, "IN_SHIFT 15"},
      '{1'b1, REG_SLIP, 32'h00FF_FFFF, 0, "slip 2^24-1"},
      '{1'b1, REG_SLIP, 32'hFF00_0001, 0, "slip -(2^24-1)"},
      '{1'b1, REG_SLIP, 32'h0100_0000, 18, "slip 2^24"},
      '{1'b1, REG_SLIP, 32'hFF00_0000, 18, "slip -2^24"},
      '{1'b1, REG_SLIP, 32'h7FFF_FFFF, 18, "slip 2^31-1"},
      '{1'b1, REG_SLIP, 32'h8000_0000, 18, "slip -2^31"},
      '{1'b0, REG_SLIP, 32'h0100_0000, 0, ""},
      '{1'b1, REG_ACQ, 32'h0C01_0010, 17, "IN_SHIFT 12 and slip 2^24"},
      '{1'b0, REG_FRONTEND, 32'h0400_010A, 0, ""},
      '{1'b1, REG_ACQ, 32'h0C01_0010, 15, "AGC shift 1, IN_SHIFT 12 and slip 2^24"},
      '{1'b0, REG_FRONTEND, 32'h0400_040A, 0, ""},
      '{1'b1, REG_SLIP, 32'h0000_0000, 0, "slip 0"},
      '{1'b0, REG_SLIP, 32'h0000_0000, 0, ""},
      '{1'b0, REG_CODE_PERIOD, 32'd127, 0, ""},
      '{1'b1, REG_ACQ, 32'h0400_8010, 19, "window 128, period 127, M 1024"},
      '{1'b1, REG_ACQ, 32'h0400_F810, 19, "window 248, period 127, M 1024"},
      '{1'b1, REG_ACQ, 32'h0401_0010, 0, "window 256, period 127, M 1024"},
      '{1'b1, REG_ACQ, 32'h0400_8002, 0, "window 128, period 127, M 128"},
      '{1'b0, REG_CODE_PERIOD, 32'd126, 0, ""},
      '{1'b1, REG_ACQ, 32'h0400_8002, 19, "window 128, period 126, M 128"},
      '{1'b1, REG_ACQ, 32'h0401_0002, 0, "window 256, period 126, M 128"},
      '{1'b1, REG_CODE_PERIOD, 32'd1023, 0, "period 1023"}
  };

  task automatic test_legality();
    $display("tb_regs: legality rules");
    write_reg(REG_IRQ_ENABLE, 32'(1 << IRQ_CFG_ERROR));
    foreach (legality_steps[i]) begin
      if (legality_steps[i].attempt) begin
        try_field(legality_steps[i].addr, legality_steps[i].value, legality_steps[i].rule,
                  legality_steps[i].what);
      end else begin
        write_shadow(legality_steps[i].addr, legality_steps[i].value);
      end
    end
    write_reg(REG_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_cancel();
    int updates;
    $display("tb_regs: cancel, and request with cancel");
    write_reg(REG_CTRL, 32'h1);
    write_shadow(REG_SF, 32'd32);
    updates = cfg_updates;
    write_reg(REG_UPDATE, 32'h1);
    expect_pending(1, "after the request");
    write_reg(REG_UPDATE, 32'h2);
    expect_pending(0, "after the cancel");
    write_shadow(REG_SF, 32'd48);
    expect_reg(REG_SF, 32'd48, "(shadow write after the cancel)");
    boundary();
    idle(APPLY_WAIT);
    check(cfg_updates == updates, "cancelled set applied");
    expect_active("old");

    // Request and cancel in one write, with and without a set pending
    write_reg(REG_UPDATE, 32'h3);
    expect_pending(0, "after request and cancel together");
    write_reg(REG_UPDATE, 32'h1);
    expect_pending(1, "after a second request");
    write_reg(REG_UPDATE, 32'h3);
    expect_pending(0, "after request and cancel together on a pending set");
    boundary();
    idle(APPLY_WAIT);
    check(cfg_updates == updates, "set applied after request and cancel together");
    expect_active("old");

    // A later request still works
    write_reg(REG_UPDATE, 32'h1);
    boundary();
    idle(APPLY_WAIT);
    active = shadow;
    expect_active("requested");
    write_reg(REG_CTRL, 32'h0);
  endtask

  task automatic test_request_at_boundary();
    logic [31:0] rdata;
    bit          err;
    int          updates;
    $display("tb_regs: request in the cycle of a boundary");
    write_reg(REG_CTRL, 32'h1);
    write_shadow(REG_DATA_SYMBOLS, 32'd1000);
    updates = cfg_updates;
    access_dwell.boundary = 1'b1;
    apb(1, REG_UPDATE, 32'h1, 4'hF, rdata, err);
    check(!err, "request refused");
    idle(10);
    expect_pending(1, "after a request in the cycle of a boundary");
    check(cfg_updates == updates, "set applied at the boundary of its own request cycle");
    expect_active("old");
    boundary();
    idle(APPLY_WAIT);
    active = shadow;
    expect_active("requested");
    check(cfg_updates == updates + 1, "set not applied at the next boundary");
    write_reg(REG_CTRL, 32'h0);
  endtask

  // Event that sets each interrupt bit
  function automatic void event_for(int bit_index, output dwell_event_t dwell,
                                    output burst_event_t burst, output out_event_t out);
    dwell = '0;
    burst = '0;
    out   = '0;
    unique case (bit_index)
      IRQ_BURST_DONE: burst.complete = 1'b1;
      IRQ_UW_MISS: burst.uw_miss = 1'b1;
      IRQ_TRUNCATED: burst.truncated = 1'b1;
      IRQ_LOST_BURST: out.lost_burst = 1'b1;
      IRQ_OVERFLOW: begin
        out.overflow = 1'b1;
        out.dropped_word = 1'b1;
      end
      IRQ_LOCK_LOSS: dwell.lock_loss = 1'b1;
      IRQ_HANDOFF: dwell.handoff = 1'b1;
      default: begin
      end
    endcase
  endfunction

  task automatic test_irq();
    dwell_event_t dwell;
    burst_event_t burst;
    out_event_t out;
    logic [31:0] data;
    $display("tb_regs: interrupt bits, enables and W1C against a hardware event");
    for (int b = 0; b < IRQ_W; b++) begin
      if (b == IRQ_CFG_ERROR) continue;
      event_for(b, dwell, burst, out);
      pulse(dwell, burst, out);
      idle(1);
      expect_reg(REG_IRQ_STATUS, 32'(1 << b), $sformatf("(event of interrupt bit %0d)", b));
      check(!irq, "interrupt while disabled");
      write_reg(REG_IRQ_ENABLE, 32'hFF & ~32'(1 << b));
      check(!irq, "interrupt with its own bit disabled");
      write_reg(REG_IRQ_ENABLE, 32'(1 << b));
      check(irq, $sformatf("no interrupt for enabled bit %0d", b));

      // Write 1 in the cycle the hardware sets the bit again
      event_for(b, access_dwell, access_burst, access_out);
      write_reg(REG_IRQ_STATUS, 32'hFF);
      expect_reg(REG_IRQ_STATUS, 32'(1 << b), $sformatf(
                 "(bit %0d cleared in the cycle of its event)", b));
      check(irq, "interrupt lost to a W1C in the event cycle");
      write_reg(REG_IRQ_STATUS, 32'hFF & ~32'(1 << b));
      expect_reg(REG_IRQ_STATUS, 32'(1 << b), "(W1C of other bits)");
      write_reg(REG_IRQ_STATUS, 32'(1 << b));
      expect_reg(REG_IRQ_STATUS, 32'h0, $sformatf("(bit %0d after W1C)", b));
      check(!irq, "interrupt after W1C");
      write_reg(REG_IRQ_ENABLE, 32'h0);
    end

    // End the burst lost at bit 3: its end raises nothing
    write_reg(REG_IRQ_STATUS, 32'hFF);
    pulse('0, '{complete: 1'b1, default: 1'b0}, '0);
    idle(1);
    expect_reg(REG_IRQ_STATUS, 32'h0, "(end of a lost burst)");

    // Aborted bursts count as truncated
    pulse('0, '{aborted: 1'b1, default: 1'b0}, '0);
    idle(1);
    expect_reg(REG_IRQ_STATUS, 32'(1 << IRQ_TRUNCATED), "(aborted burst)");
    write_reg(REG_IRQ_STATUS, 32'hFF);

    // Several bits at once
    write_reg(REG_IRQ_ENABLE, 32'h81);
    pulse('{handoff: 1'b1, lock_loss: 1'b1, default: 1'b0}, '{uw_miss: 1'b1, default: 1'b0}, '0);
    idle(1);
    read_reg(REG_IRQ_STATUS, data);
    check(data == 32'hC2, $sformatf("IRQ_STATUS %02h after three events, expected c2", data));
    check(irq, "no interrupt for HANDOFF");
    write_reg(REG_IRQ_STATUS, 32'h80);
    check(!irq, "interrupt with only disabled bits set");
    write_reg(REG_IRQ_STATUS, 32'hFF);
    write_reg(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Counter of each statistic for a set of events
  // A lost burst's end is not counted, so the model tracks it
  bit model_lost = 1'b0;

  function automatic void count_events(dwell_event_t dwell, burst_event_t burst, out_event_t out,
                                       ref int counts[NUM_STATS]);
    bit counted = !model_lost && !out.lost_burst;
    bit ended = burst.complete || burst.uw_miss || burst.truncated || burst.aborted;
    counts[STAT_HANDOFFS] += int'(dwell.handoff);
    counts[STAT_FALSE_ALARMS] += int'(dwell.false_alarm);
    counts[STAT_UW_MISSES] += int'(counted && burst.uw_miss);
    counts[STAT_LOCK_LOSSES] += int'(dwell.lock_loss);
    counts[STAT_REACQS] += int'(dwell.reacq);
    counts[STAT_BURSTS_DONE] += int'(counted && burst.complete);
    counts[STAT_BURSTS_TRUNC] += int'(counted && (burst.truncated || burst.aborted));
    if (ended) model_lost = 1'b0;
    else if (out.lost_burst) model_lost = 1'b1;
    counts[STAT_SYMBOLS] += int'(out.symbol);
    counts[STAT_DROPPED_WORDS] += int'(out.dropped_word);
    counts[STAT_LOST_BURSTS] += int'(out.lost_burst);
  endfunction

  task automatic expect_stats(int counts[NUM_STATS], string what);
    for (int s = 0; s < NUM_STATS; s++) begin
      expect_reg(REG_STAT_BASE + 12'(4 * s), 32'(counts[s]), $sformatf("(statistic %0d %s)", s, what
                 ));
    end
  endtask

  task automatic test_stats();
    int                  counts[NUM_STATS];
    dwell_event_t        dwell;
    burst_event_t        burst;
    out_event_t          out;
    logic         [31:0] data;
    $display("tb_regs: statistics, clear against an increment");
    foreach (counts[s]) counts[s] = 0;

    // Random events, some in consecutive cycles; reacquisition is left out
    // because the map does not say whether it also counts as a lock loss
    for (int n = 0; n < 300; n++) begin
      dwell = '0;
      burst = '0;
      out = '0;
      dwell.handoff = 1'($urandom_range(1));
      dwell.false_alarm = 1'($urandom_range(1));
      dwell.lock_loss = 1'($urandom_range(1));
      burst.uw_miss = 1'($urandom_range(1));
      burst.complete = 1'($urandom_range(1));
      burst.truncated = 1'($urandom_range(3) == 0);
      burst.aborted = !burst.truncated && 1'($urandom_range(3) == 0);
      out.symbol = 1'($urandom_range(1));
      out.dropped_word = 1'($urandom_range(1));
      out.lost_burst = 1'($urandom_range(1));
      count_events(dwell, burst, out, counts);
      @(negedge clk);
      dwell_event = dwell;
      burst_event.uw_miss = burst.uw_miss;
      burst_event.complete = burst.complete;
      burst_event.truncated = burst.truncated;
      burst_event.aborted = burst.aborted;
      out_event = out;
    end
    @(negedge clk);
    dwell_event = '0;
    burst_event = '0;
    out_event   = '0;
    expect_stats(counts, "after random events");

    // Reacquisitions
    for (int n = 0; n < 5; n++) pulse('{reacq: 1'b1, default: 1'b0}, '0, '0);
    expect_reg(REG_STAT_BASE + 12'(4 * STAT_REACQS), 32'd5, "(REACQS)");

    // A read returns the value at the start of its access phase
    access_out.symbol = 1'b1;
    read_reg(REG_STAT_BASE + 12'(4 * STAT_SYMBOLS), data);
    check(data == 32'(counts[STAT_SYMBOLS]), "read shows an increment of its own access phase");
    counts[STAT_SYMBOLS]++;
    expect_reg(REG_STAT_BASE + 12'(4 * STAT_SYMBOLS), 32'(counts[STAT_SYMBOLS]), "(after it)");

    // Clear
    write_reg(REG_UPDATE, 32'h4);
    foreach (counts[s]) counts[s] = 0;
    expect_stats(counts, "after STATS_CLEAR");
    expect_reg(REG_UPDATE, 32'h0, "(STATS_CLEAR reads 0)");

    // Clear in the cycle of an increment of every counter, no burst lost
    pulse('0, '{complete: 1'b1, default: 1'b0}, '0);
    for (int n = 0; n < 7; n++)
      pulse('{handoff: 1'b1, default: 1'b0}, '0, '{symbol: 1'b1, default: 1'b0});
    access_dwell = '{handoff: 1'b1, false_alarm: 1'b1, lock_loss: 1'b1, default: 1'b0};
    access_burst = '{uw_miss: 1'b1, complete: 1'b1, truncated: 1'b1, default: 1'b0};
    access_out   = '{symbol: 1'b1, dropped_word: 1'b1, default: 1'b0};
    write_reg(REG_UPDATE, 32'h4);
    foreach (counts[s]) counts[s] = (s == STAT_REACQS || s == STAT_LOST_BURSTS) ? 0 : 1;
    expect_stats(counts, "after a clear in the cycle of an increment");
  endtask

  task automatic test_code_pair();
    logic [31:0] even;
    logic [31:0] odd;
    $display("tb_regs: stored-code pair writes");
    code_writes = 0;
    for (int w = 0; w < CODE_WORDS; w += 9) begin
      even = $urandom;
      odd  = $urandom;
      write_reg(REG_CODE_BASE + 12'(8 * w), even);
      idle(3);
      check(code_writes == 0, "stored-code word written before its odd half");
      write_reg(REG_CODE_BASE + 12'(8 * w + 4), odd);
      idle(3);
      check(code_writes == 1, $sformatf("%0d stored-code writes for one pair", code_writes));
      check(
          last_code_write.addr == CODE_ADDR_W'(w) && last_code_write.data == {odd, even} &&
              last_code_write.strb == 8'hFF,
          $sformatf(
          "stored-code write addr %0d data %016h strobes %b, expected %0d %08h%08h 11111111",
          last_code_write.addr,
          last_code_write.data,
          last_code_write.strb,
          w,
          odd,
          even
          ));
      expect_reg(REG_CODE_BASE + 12'(8 * w), 32'h0, "(stored code reads 0)");
      code_writes = 0;
    end
    write_reg(REG_CODE_BASE + 12'h1F8, 32'h0F0F_0F0F);
    write_reg(REG_CODE_BASE + 12'h1FC, 32'hF0F0_F0F0);
    idle(3);
    check(
        code_writes == 1 && last_code_write.addr == CODE_ADDR_W'(CODE_WORDS - 1) &&
          last_code_write.data == 64'hF0F0_F0F0_0F0F_0F0F && last_code_write.strb == 8'hFF,
        "last stored-code pair");

    // Byte strobes: the pair write changes only the bytes strobed in its two words, and the even
    // strobes collect until the pair write
    code_writes = 0;
    write_reg(REG_CODE_BASE + 12'h010, 32'h1111_1111, 4'b0001);
    write_reg(REG_CODE_BASE + 12'h010, 32'h2222_2222, 4'b0100);
    write_reg(REG_CODE_BASE + 12'h014, 32'h3333_3333, 4'b1010);
    idle(3);
    check(
        code_writes == 1 && last_code_write.addr == CODE_ADDR_W'(2) &&
            last_code_write.strb == 8'b1010_0101 &&
            (last_code_write.data & 64'hFF00_FF00_00FF_00FF) == 64'h3300_3300_0022_0011,
        $sformatf(
        "stored-code pair with strobes: addr %0d data %016h strobes %b",
        last_code_write.addr,
        last_code_write.data,
        last_code_write.strb
        ));
    code_writes = 0;
    write_reg(REG_CODE_BASE + 12'h01C, 32'h4444_4444, 4'b1000);
    idle(3);
    check(
        code_writes == 1 && last_code_write.addr == CODE_ADDR_W'(3) &&
            last_code_write.strb == 8'b1000_0000 && last_code_write.data[63:56] == 8'h44,
        $sformatf(
        "odd word alone: addr %0d data %016h strobes %b",
        last_code_write.addr,
        last_code_write.data,
        last_code_write.strb
        ));
    code_writes = 0;
    code_strobed_writes = 0;
    for (int w = 0; w < 2 * CODE_WORDS; w++) begin
      write_reg(REG_CODE_BASE + 12'(4 * w), $urandom, 4'b0000);
    end
    idle(3);
    check(code_writes == CODE_WORDS && code_strobed_writes == 0, $sformatf(
          "%0d stored-code writes, %0d with strobes, for %0d pairs written without strobes",
          code_writes,
          code_strobed_writes,
          CODE_WORDS
          ));
  endtask

  task automatic test_nudge();
    $display("tb_regs: nudge pulse");
    for (int n = 0; n < 6; n++) begin
      logic [7:0] step;
      logic [1:0] finger;
      step   = 8'($urandom);
      finger = 2'($urandom);
      nudges = 0;
      write_reg(REG_NUDGE, {22'h0, finger, step});
      idle(4);
      check(nudges == 1, $sformatf("nudge valid for %0d cycles", nudges));
      check(last_nudge.nudge_finger == finger && last_nudge.nudge_step == step, $sformatf(
            "nudge finger %0d step %0d, expected %0d %0d",
            last_nudge.nudge_finger,
            last_nudge.nudge_step,
            finger,
            step
            ));
      expect_reg(REG_NUDGE, 32'h0, "(NUDGE reads 0)");
    end
  endtask

  task automatic test_reset_access();
    logic [31:0] data;
    $display("tb_regs: reset, PREADY in reset, access in the first cycle after reset");

    // Change state, then reset
    write_reg(REG_IRQ_ENABLE, 32'h5A);
    write_reg(REG_CTRL, 32'h3);
    write_shadow(REG_SF, 32'd512);
    write_reg(REG_UPDATE, 32'h1);
    pulse('{handoff: 1'b1, default: 1'b0}, '0, '{symbol: 1'b1, default: 1'b0});
    pulse('0, '0, '0);

    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = REG_ID;
    @(negedge clk);
    penable = 1'b1;
    repeat (4) begin
      @(negedge clk);
      #1;
      check(!pready, "PREADY high in reset");
      check(prdata == '0 && !pslverr, "PRDATA or PSLVERR not 0 in reset");
      check(!irq && ctrl == '0 && !code_write.valid, "outputs not idle in reset");
    end

    // Setup phase in the last reset cycle, access phase in the first after
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = REG_IRQ_ENABLE;
    pwdata  = 32'h3C;
    pstrb   = 4'hF;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    check(pready, "PREADY low in the first access phase after reset");
    check(!pslverr, "PSLVERR in the first access phase after reset");
    repeat (4) begin
      if (pready) break;
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    reset_sets();

    expect_reg(REG_IRQ_ENABLE, 32'h3C, "(write in the first cycle after reset)");
    foreach (regs[i]) begin
      if (!regs[i].reset_known || regs[i].addr == REG_IRQ_ENABLE) continue;
      read_reg(regs[i].addr, data);
      check(data == regs[i].reset, $sformatf(
            "%s reads %08h after a second reset, expected %08h", regs[i].name, data, regs[i].reset
            ));
    end
    expect_active("reset");
  endtask

  task automatic test_status_inputs();
    logic [31:0] want;
    $display("tb_regs: status and read-through registers");
    for (int n = 0; n < 20; n++) begin
      @(negedge clk);
      state = channel_state_e'($urandom_range(5));
      for (int f = 0; f < NUM_FINGERS; f++) begin
        finger_status[f].active = 1'($urandom);
        finger_status[f].locked = 1'($urandom);
      end
      finger_status[0].disc = $urandom;
      burst_event.in_burst = 1'($urandom);
      agc_gain = 16'($urandom);
      power = $urandom;
      freq = $urandom;
      burst_seq = $urandom;
      idle(2);
      want = {
        16'h0,
        finger_status[3].locked,
        finger_status[2].locked,
        finger_status[1].locked,
        finger_status[0].locked,
        finger_status[3].active,
        finger_status[2].active,
        finger_status[1].active,
        finger_status[0].active,
        3'h0,
        burst_event.in_burst,
        1'b0,
        3'(state)
      };
      expect_reg(REG_STATUS, want, "(STATUS)");
      expect_reg(REG_AGC_GAIN, 32'(agc_gain), "(AGC_GAIN)");
      expect_reg(REG_POWER, power, "(POWER)");
      expect_reg(REG_FREQ, freq, "(FREQ)");
      expect_reg(REG_DISC, 32'(finger_status[0].disc), "(DISC)");
      expect_reg(REG_BURST_SEQ, burst_seq, "(BURST_SEQ)");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    $display("tb_regs: test %s", test_name);
    started = 1'b0;
    watchdog_limit = 200000;
    cycle = 0;
    checks = 0;
    errors = 0;
    cfg_updates = 0;
    code_writes = 0;
    nudges = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    access_dwell = '0;
    access_burst = '0;
    access_out = '0;
    clear_inputs();
    build_map();
    reset_sets();
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;

    started = 1'b1;
  end

  function automatic void finish_test();
    $display("tb_regs: %0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  endfunction

  // One process per test, so that each compiles as a function of its own
  initial begin
    wait (started);
    if (test_name == "reset_values") begin
      test_reset_values();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "strobes") begin
      read_sets();
      test_strobes();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "errors") begin
      read_sets();
      test_errors();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "update_boundary") begin
      read_sets();
      test_update_boundary();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "update_disabled") begin
      read_sets();
      test_update_disabled();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "legality") begin
      read_sets();
      test_legality();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "cancel") begin
      read_sets();
      test_cancel();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "request_at_boundary") begin
      read_sets();
      test_request_at_boundary();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "irq") begin
      test_irq();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "stats") begin
      test_stats();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "code_pair") begin
      test_code_pair();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "nudge") begin
      test_nudge();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "reset_access") begin
      test_reset_access();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "status_inputs") begin
      test_status_inputs();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (!(test_name inside {"reset_values", "strobes", "errors", "update_boundary", "update_disabled", "legality", "cancel", "request_at_boundary", "irq", "stats", "code_pair", "nudge", "reset_access", "status_inputs"})) begin
      $display("TEST FAILED: unknown test '%s'", test_name);
      $finish;
    end
  end

endmodule
