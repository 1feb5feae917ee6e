// Sunfish-DSSS registers

module snf_regs
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Configuration and controls
    output cfg_t        o_cfg,
    output logic        o_cfg_update,
    output logic        o_cfg_pending,
    output ctrl_t       o_ctrl,
    output code_write_t o_code_write,

    // Status and events
    input  channel_state_e                   i_state,
    input  finger_status_t [NUM_FINGERS-1:0] i_finger_status,
    input  logic           [     GAIN_W-1:0] i_agc_gain,
    input  logic           [    POWER_W-1:0] i_power,
    input  logic           [     FREQ_W-1:0] i_freq,
    input  logic           [      SEQ_W-1:0] i_burst_seq,
    input  dwell_event_t                     i_dwell_event,
    input  burst_event_t                     i_burst_event,
    input  out_event_t                       i_out_event,
    output logic                             o_irq
);

  localparam int CODE_PAIR_W = CODE_WORD_W / 2;
  localparam int UW_WORDS = UW_BITS / APB_DATA_W;

  // Reset coefficients: root-raised-cosine, roll-off 0.35, unity DC gain
  localparam logic signed [COEF_W-1:0] RRC_RESET[RRC_COEFS] = '{
      16'sd51,
      -16'sd64,
      16'sd4,
      16'sd61,
      -16'sd96,
      16'sd45,
      16'sd123,
      -16'sd190,
      16'sd33,
      16'sd157,
      -16'sd417,
      16'sd419,
      16'sd935,
      -16'sd2213,
      -16'sd1387,
      16'sd9952,
      16'sd17942
  };

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_RO,
    KIND_RW,
    KIND_SHADOW
  } reg_kind_e;

  // Reset configuration
  function automatic cfg_t reset_cfg();
    cfg_t cfg;
    cfg = '0;
    cfg.sf = SF_W'(16);
    cfg.code_period = CODE_PHASE_W'(1023);
    cfg.lfsr_degree = 5'd10;
    cfg.lfsr_a_poly = LFSR_W'('h000009);
    cfg.lfsr_a_fill = LFSR_W'('h0003FF);
    cfg.lfsr_b_poly = LFSR_W'('h00034D);
    cfg.lfsr_b_fill = LFSR_W'('h0003FF);
    cfg.dc_shift = 4'd10;
    cfg.agc_shift = 4'd4;
    cfg.agc_target = GAIN_W'('h0400);
    for (int k = 0; k < RRC_COEFS; k++) begin
      cfg.rrc_coef[k*COEF_W+:COEF_W] = RRC_RESET[k];
    end
    cfg.fll_k1 = 5'd2;
    cfg.fll_k2 = 5'd6;
    cfg.fll_dumps = 16'd64;
    cfg.afc_avg_shift = 4'd5;
    cfg.afc_gain = 5'd7;
    cfg.acq_segments = 5'd16;
    cfg.acq_window = (OFFSET_W + 1)'(256);
    cfg.acq_in_shift = 4'd4;
    cfg.acq_mag_shift = 5'd8;
    cfg.acq_levels = LEVEL_W'(1);
    for (int l = 0; l < NUM_LEVELS; l++) begin
      cfg.level[l].dwells = ACQ_DWELLS_W'(1);
      cfg.level[l].thresh = THRESH_W'('h0800);
    end
    cfg.path_thresh = THRESH_W'('h0A00);
    cfg.path_window = 6'd32;
    cfg.reacq_window = 6'd32;
    cfg.reacq_timeout = 16'd64;
    cfg.el_offset = 6'd32;
    cfg.dll_k1 = 5'd4;
    cfg.dll_k2 = 5'd10;
    cfg.lock_max = 8'd16;
    cfg.dump_chips = SF_W'(64);
    cfg.lock_dwell = 8'd4;
    cfg.lock_thresh = 16'h01F2;
    cfg.stl_shift = 4'd4;
    cfg.stl_limit = 6'd1;
    cfg.soft_shift = 4'd4;
    cfg.uw_len = 7'd32;
    cfg.uw_max_err = 7'd2;
    cfg.uw_timeout = 16'd256;
    cfg.data_symbols = DATA_SYMBOLS_W'(256);
    return cfg;
  endfunction

  // Legality check, first failing rule
  // The check reads only the ranged fields of the set.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cfg_error_e check_cfg(cfg_t cfg);
    logic [SF_W:0] sf_value;
    logic          dwells_bad;
    logic [   7:0] uw_bits;
    dwells_bad = 1'b0;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (LEVEL_W'(l) < cfg.acq_levels && (cfg.level[l].dwells == '0 || cfg.level[l].dwells > 512)) begin
        dwells_bad = 1'b1;
      end
    end
    sf_value = {1'b0, cfg.sf};
    uw_bits  = cfg.dqpsk ? {cfg.uw_len, 1'b0} : {1'b0, cfg.uw_len};
    if (sf_value < 4 || sf_value > 65536) return CFG_ERR_SF;
    if (cfg.code_period < 2 || (cfg.stored_code && cfg.code_period > CODE_PHASE_W'(CODE_CHIPS))) begin
      return CFG_ERR_CODE_PERIOD;
    end
    if (cfg.lfsr_degree < 2 || cfg.lfsr_degree > 24) return CFG_ERR_LFSR_DEGREE;
    if (cfg.acq_segments == '0 || cfg.acq_segments > 5'(ACQ_SEGMENTS)) return CFG_ERR_SEGMENTS;
    if (cfg.acq_window < 64 || cfg.acq_window > (OFFSET_W + 1)'(ACQ_OFFSETS) || cfg.acq_window[2:0] != '0) begin
      return CFG_ERR_WINDOW;
    end
    if (cfg.acq_levels == '0 || cfg.acq_levels > LEVEL_W'(NUM_LEVELS)) return CFG_ERR_LEVELS;
    if (dwells_bad) return CFG_ERR_LEVEL_DWELLS;
    if (cfg.el_offset < 2 || cfg.el_offset > 32) return CFG_ERR_EL_OFFSET;
    if (cfg.uw_len == '0 || cfg.uw_len > 7'(UW_MAX)) return CFG_ERR_UW_LENGTH;
    if (cfg.data_symbols == '0) return CFG_ERR_DATA_SYMBOLS;
    if (cfg.dump_chips < 4 || {1'b0, cfg.dump_chips} > (SF_W + 1)'(65536)) begin
      return CFG_ERR_DUMP_CHIPS;
    end
    if (cfg.path_window == '0 || cfg.path_window > 32) return CFG_ERR_PATH_WINDOW;
    if (8'(cfg.uw_max_err) > uw_bits) return CFG_ERR_UW_MAX_ERR;
    if (cfg.lock_dwell == '0) return CFG_ERR_LOCK_DWELL;
    if (cfg.agc_shift < 2) return CFG_ERR_AGC_SHIFT;
    if (cfg.acq_in_shift > 4'd11) return CFG_ERR_IN_SHIFT;
    if ($signed(cfg.acq_slip) >= 32'sh0100_0000 || $signed(cfg.acq_slip) <= -32'sh0100_0000) begin
      return CFG_ERR_SLIP;
    end
    if (cfg.code_period + 2 <= CODE_PHASE_W'({cfg.acq_segments, 6'd0}) &&
        (CODE_PHASE_W + 1)'(cfg.acq_window) < {cfg.code_period, 1'b0}) begin
      return CFG_ERR_SHORT_WINDOW;
    end
    return CFG_ERR_NONE;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Merge a write under byte strobes
  function automatic logic [APB_DATA_W-1:0] merge(
      logic [APB_DATA_W-1:0] old_value, logic [APB_DATA_W-1:0] new_value, logic [3:0] strobe);
    logic [APB_DATA_W-1:0] result;
    for (int b = 0; b < 4; b++) begin
      result[b*8+:8] = strobe[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return result;
  endfunction

  // Shadow register image
  function automatic logic [APB_DATA_W-1:0] read_shadow(cfg_t cfg, logic [APB_ADDR_W-1:0] addr);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    unique case (addr)
      REG_MODE: value = {28'd0, cfg.dot_disc, cfg.triggered, cfg.stored_code, cfg.dqpsk};
      REG_SF: value = 32'(cfg.sf);
      REG_CODE_PERIOD: value = 32'(cfg.code_period);
      REG_LFSR_DEGREE: value = 32'(cfg.lfsr_degree);
      REG_LFSR_A_POLY: value = 32'(cfg.lfsr_a_poly);
      REG_LFSR_A_FILL: value = 32'(cfg.lfsr_a_fill);
      REG_LFSR_B_POLY: value = 32'(cfg.lfsr_b_poly);
      REG_LFSR_B_FILL: value = 32'(cfg.lfsr_b_fill);
      REG_FRONTEND: value = {cfg.agc_target, 4'd0, cfg.agc_shift, 4'd0, cfg.dc_shift};
      REG_SEARCH_CENTRE: value = cfg.search_centre;
      REG_FLL: value = {cfg.fll_dumps, cfg.fll_steps, cfg.fll_k2, 3'd0, cfg.fll_k1};
      REG_AFC: value = {19'd0, cfg.afc_gain, 4'd0, cfg.afc_avg_shift};
      REG_ACQ: value = {4'd0, cfg.acq_in_shift, 4'd0, cfg.acq_window, 3'd0, cfg.acq_segments};
      REG_ACQ_SCALE: value = {20'd0, cfg.acq_levels, 3'd0, cfg.acq_mag_shift};
      REG_SLIP: value = cfg.acq_slip;
      REG_PATH: value = {2'd0, cfg.reacq_window, 2'd0, cfg.path_window, cfg.path_thresh};
      REG_REACQ: value = 32'(cfg.reacq_timeout);
      REG_FINGER: value = {cfg.lock_max, 3'd0, cfg.dll_k2, 3'd0, cfg.dll_k1, 2'd0, cfg.el_offset};
      REG_DUMP: value = 32'(cfg.dump_chips);
      REG_LOCK: value = {cfg.lock_thresh, 8'd0, cfg.lock_dwell};
      REG_SYMBOL: value = {12'd0, cfg.soft_shift, 2'd0, cfg.stl_limit, 4'd0, cfg.stl_shift};
      REG_UW: value = {cfg.uw_timeout, 1'b0, cfg.uw_max_err, 1'b0, cfg.uw_len};
      REG_DATA_SYMBOLS: value = 32'(cfg.data_symbols);
      default: begin
        for (int l = 0; l < NUM_LEVELS; l++) begin
          if (addr == REG_LEVEL_BASE + APB_ADDR_W'(4 * l)) begin
            value = {cfg.level[l].thresh, 6'd0, cfg.level[l].dwells};
          end
        end
        for (int w = 0; w < UW_WORDS; w++) begin
          if (addr == REG_UW_PATTERN_BASE + APB_ADDR_W'(4 * w)) begin
            value = cfg.uw_pattern[w*APB_DATA_W+:APB_DATA_W];
          end
        end
        for (int k = 0; k < RRC_COEFS; k++) begin
          if (addr == REG_RRC_BASE + APB_ADDR_W'(4 * k)) begin
            value = 32'(cfg.rrc_coef[k*COEF_W+:COEF_W]);
          end
        end
      end
    endcase
    return value;
  endfunction

  // Shadow register write
  function automatic cfg_t write_shadow(cfg_t cfg, logic [APB_ADDR_W-1:0] addr,
                                        logic [APB_DATA_W-1:0] value);
    cfg_t result;
    result = cfg;
    unique case (addr)
      REG_MODE: begin
        result.dqpsk       = value[0];
        result.stored_code = value[1];
        result.triggered   = value[2];
        result.dot_disc    = value[3];
      end
      REG_SF:            result.sf = value[SF_W-1:0];
      REG_CODE_PERIOD:   result.code_period = value[CODE_PHASE_W-1:0];
      REG_LFSR_DEGREE:   result.lfsr_degree = value[4:0];
      REG_LFSR_A_POLY:   result.lfsr_a_poly = value[LFSR_W-1:0];
      REG_LFSR_A_FILL:   result.lfsr_a_fill = value[LFSR_W-1:0];
      REG_LFSR_B_POLY:   result.lfsr_b_poly = value[LFSR_W-1:0];
      REG_LFSR_B_FILL:   result.lfsr_b_fill = value[LFSR_W-1:0];
      REG_FRONTEND: begin
        result.dc_shift   = value[3:0];
        result.agc_shift  = value[11:8];
        result.agc_target = value[31:16];
      end
      REG_SEARCH_CENTRE: result.search_centre = value;
      REG_FLL: begin
        result.fll_k1    = value[4:0];
        result.fll_k2    = value[12:8];
        result.fll_dumps = value[31:16];
        result.fll_steps = value[15:13];
      end
      REG_AFC: begin
        result.afc_avg_shift = value[3:0];
        result.afc_gain      = value[12:8];
      end
      REG_ACQ: begin
        result.acq_segments = value[4:0];
        result.acq_window   = value[19:8];
        result.acq_in_shift = value[27:24];
      end
      REG_ACQ_SCALE: begin
        result.acq_mag_shift = value[4:0];
        result.acq_levels    = value[11:8];
      end
      REG_SLIP:          result.acq_slip = value;
      REG_PATH: begin
        result.path_thresh  = value[15:0];
        result.path_window  = value[21:16];
        result.reacq_window = value[29:24];
      end
      REG_REACQ:         result.reacq_timeout = value[15:0];
      REG_FINGER: begin
        result.el_offset = value[5:0];
        result.dll_k1    = value[12:8];
        result.dll_k2    = value[20:16];
        result.lock_max  = value[31:24];
      end
      REG_DUMP:          result.dump_chips = value[SF_W-1:0];
      REG_LOCK: begin
        result.lock_dwell  = value[7:0];
        result.lock_thresh = value[31:16];
      end
      REG_SYMBOL: begin
        result.stl_shift  = value[3:0];
        result.stl_limit  = value[13:8];
        result.soft_shift = value[19:16];
      end
      REG_UW: begin
        result.uw_len     = value[6:0];
        result.uw_max_err = value[14:8];
        result.uw_timeout = value[31:16];
      end
      REG_DATA_SYMBOLS:  result.data_symbols = value[DATA_SYMBOLS_W-1:0];
      default: begin
        for (int l = 0; l < NUM_LEVELS; l++) begin
          if (addr == REG_LEVEL_BASE + APB_ADDR_W'(4 * l)) begin
            result.level[l].dwells = value[ACQ_DWELLS_W-1:0];
            result.level[l].thresh = value[31:16];
          end
        end
        for (int w = 0; w < UW_WORDS; w++) begin
          if (addr == REG_UW_PATTERN_BASE + APB_ADDR_W'(4 * w)) begin
            result.uw_pattern[w*APB_DATA_W+:APB_DATA_W] = value;
          end
        end
        for (int k = 0; k < RRC_COEFS; k++) begin
          if (addr == REG_RRC_BASE + APB_ADDR_W'(4 * k)) begin
            result.rrc_coef[k*COEF_W+:COEF_W] = value[COEF_W-1:0];
          end
        end
      end
    endcase
    return result;
  endfunction

  // Kind of each address
  function automatic reg_kind_e decode(logic [APB_ADDR_W-1:0] addr);
    reg_kind_e kind;
    kind = KIND_NONE;
    unique case (addr)
      REG_ID, REG_STATUS, REG_CFG_ERROR, REG_AGC_GAIN, REG_POWER, REG_FREQ, REG_DISC, REG_BURST_SEQ:
      kind = KIND_RO;
      REG_CTRL, REG_UPDATE, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_NUDGE: kind = KIND_RW;
      REG_MODE, REG_SF, REG_CODE_PERIOD, REG_LFSR_DEGREE, REG_LFSR_A_POLY, REG_LFSR_A_FILL,
          REG_LFSR_B_POLY, REG_LFSR_B_FILL, REG_FRONTEND, REG_SEARCH_CENTRE, REG_FLL, REG_AFC,
          REG_ACQ, REG_ACQ_SCALE, REG_SLIP, REG_PATH, REG_REACQ, REG_FINGER, REG_DUMP, REG_LOCK,
          REG_SYMBOL, REG_UW, REG_DATA_SYMBOLS:
      kind = KIND_SHADOW;
      default: begin
        if (addr >= REG_LEVEL_BASE && addr < REG_LEVEL_BASE + APB_ADDR_W'(4 * NUM_LEVELS)) begin
          kind = KIND_SHADOW;
        end
        if (addr >= REG_UW_PATTERN_BASE && addr < REG_UW_PATTERN_BASE + APB_ADDR_W'(4 * UW_WORDS)) begin
          kind = KIND_SHADOW;
        end
        if (addr >= REG_RRC_BASE && addr < REG_RRC_BASE + APB_ADDR_W'(4 * RRC_COEFS)) begin
          kind = KIND_SHADOW;
        end
        if (addr >= REG_STAT_BASE && addr < REG_STAT_BASE + APB_ADDR_W'(4 * NUM_STATS)) begin
          kind = KIND_RO;
        end
        if (addr >= REG_CODE_BASE && addr < REG_CODE_BASE + APB_ADDR_W'(8 * CODE_WORDS)) begin
          kind = KIND_RW;
        end
      end
    endcase
    return kind;
  endfunction

  // State
  cfg_t                                      shadow_r;
  cfg_t                                      shadow_nxt;
  cfg_t                                      active_r;
  logic                                      cfg_update_r;
  logic                                      pending_r;
  logic                                      pending_nxt;
  cfg_error_e                                cfg_error_r;
  cfg_error_e                                cfg_error_nxt;
  logic                                      enable_r;
  logic                                      agc_freeze_r;
  logic        [      IRQ_W-1:0]             irq_status_r;
  logic        [      IRQ_W-1:0]             irq_status_nxt;
  logic        [      IRQ_W-1:0]             irq_enable_r;
  logic        [      IRQ_W-1:0]             irq_event;
  logic        [  NUM_STATS-1:0][STAT_W-1:0] stat_r;
  logic        [  NUM_STATS-1:0]             stat_event;
  logic                                      stats_clear;
  logic                                      nudge_valid_r;
  logic        [   FINGER_W-1:0]             nudge_finger_r;
  logic signed [            7:0]             nudge_step_r;
  logic        [CODE_PAIR_W-1:0]             code_low_r;
  logic        [            3:0]             code_low_strb_r;
  code_write_t                               code_write_r;

  // Access decode
  logic                                      access;
  logic                                      write_access;
  logic                                      read_access;
  logic        [ APB_ADDR_W-1:0]             addr;
  reg_kind_e                                 kind;
  logic                                      code_access;
  logic                                      error;
  logic                                      write_ok;
  logic        [ APB_DATA_W-1:0]             read_value;
  logic        [ APB_DATA_W-1:0]             status_value;
  logic                                      boundary;
  logic                                      request;
  logic                                      cancel;
  cfg_error_e                                request_error;

  assign access = i_rst_n && i_psel && i_penable;
  assign write_access = access && i_pwrite;
  assign read_access = access && !i_pwrite;
  assign addr = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign kind = decode(addr);
  assign code_access = addr >= REG_CODE_BASE;

  // Error response
  always_comb begin
    error = 1'b0;
    if (kind == KIND_NONE) begin
      error = 1'b1;
    end else if (i_pwrite && kind == KIND_RO) begin
      error = 1'b1;
    end else if (i_pwrite && code_access && enable_r) begin
      error = 1'b1;
    end else if (i_pwrite && kind == KIND_SHADOW && pending_r) begin
      error = 1'b1;
    end
  end

  assign write_ok = write_access && !error;

  // Update request and cancel
  assign request = write_ok && addr == REG_UPDATE && i_pstrb[0] && i_pwdata[0];
  assign cancel = write_ok && addr == REG_UPDATE && i_pstrb[0] && i_pwdata[1];
  assign stats_clear = write_ok && addr == REG_UPDATE && i_pstrb[0] && i_pwdata[2];
  assign request_error = check_cfg(shadow_r);
  assign boundary = i_dwell_event.boundary || !enable_r;

  always_comb begin
    pending_nxt   = pending_r;
    cfg_error_nxt = cfg_error_r;
    if (pending_r && boundary) begin
      pending_nxt = 1'b0;
    end
    if (request && !cancel) begin
      if (request_error == CFG_ERR_NONE) begin
        pending_nxt = 1'b1;
      end else begin
        cfg_error_nxt = request_error;
      end
    end
    if (cancel) begin
      pending_nxt = 1'b0;
    end
  end

  // Shadow writes
  always_comb begin
    shadow_nxt = shadow_r;
    if (write_ok && kind == KIND_SHADOW) begin
      shadow_nxt =
          write_shadow(shadow_r, addr, merge(read_shadow(shadow_r, addr), i_pwdata, i_pstrb));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r     <= reset_cfg();
      active_r     <= reset_cfg();
      cfg_update_r <= 1'b0;
      pending_r    <= 1'b0;
      cfg_error_r  <= CFG_ERR_NONE;
    end else begin
      shadow_r     <= shadow_nxt;
      cfg_update_r <= 1'b0;
      pending_r    <= pending_nxt;
      cfg_error_r  <= cfg_error_nxt;
      if (pending_r && boundary && !cancel) begin
        active_r     <= shadow_r;
        cfg_update_r <= 1'b1;
      end
    end
  end

  // Immediate controls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      agc_freeze_r   <= 1'b0;
      irq_enable_r   <= '0;
      nudge_valid_r  <= 1'b0;
      nudge_finger_r <= '0;
      nudge_step_r   <= '0;
    end else begin
      nudge_valid_r <= 1'b0;
      if (write_ok && addr == REG_CTRL && i_pstrb[0]) begin
        enable_r     <= i_pwdata[0];
        agc_freeze_r <= i_pwdata[1];
      end
      if (write_ok && addr == REG_IRQ_ENABLE && i_pstrb[0]) begin
        irq_enable_r <= i_pwdata[IRQ_W-1:0];
      end
      if (write_ok && addr == REG_NUDGE) begin
        nudge_valid_r  <= 1'b1;
        nudge_finger_r <= i_pstrb[1] ? i_pwdata[9:8] : '0;
        nudge_step_r   <= i_pstrb[0] ? i_pwdata[7:0] : '0;
      end
    end
  end

  // Track a lost burst until its end
  // A burst that found no report room leaves nothing on the stream, so its
  // end is counted only in LOST_BURSTS and raises no end interrupt.
  logic burst_lost_r;
  logic burst_end;
  logic counted_end;

  assign burst_end = i_burst_event.complete || i_burst_event.uw_miss ||
      i_burst_event.truncated || i_burst_event.aborted;
  assign counted_end = !burst_lost_r && !i_out_event.lost_burst;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_lost_r <= 1'b0;
    end else if (burst_end) begin
      burst_lost_r <= 1'b0;
    end else if (i_out_event.lost_burst) begin
      burst_lost_r <= 1'b1;
    end
  end

  // Interrupt events
  always_comb begin
    irq_event                 = '0;
    irq_event[IRQ_BURST_DONE] = counted_end && i_burst_event.complete;
    irq_event[IRQ_UW_MISS]    = counted_end && i_burst_event.uw_miss;
    irq_event[IRQ_TRUNCATED]  = counted_end && (i_burst_event.truncated || i_burst_event.aborted);
    irq_event[IRQ_LOST_BURST] = i_out_event.lost_burst;
    irq_event[IRQ_CFG_ERROR]  = request && !cancel && request_error != CFG_ERR_NONE;
    irq_event[IRQ_OVERFLOW]   = i_out_event.overflow;
    irq_event[IRQ_LOCK_LOSS]  = i_dwell_event.lock_loss || i_dwell_event.reacq;
    irq_event[IRQ_HANDOFF]    = i_dwell_event.handoff;
  end

  // Clear on write, new events win
  always_comb begin
    irq_status_nxt = irq_status_r;
    if (write_ok && addr == REG_IRQ_STATUS && i_pstrb[0]) begin
      irq_status_nxt = irq_status_r & ~i_pwdata[IRQ_W-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
    end
  end

  // Statistics events
  always_comb begin
    stat_event = '0;
    stat_event[STAT_HANDOFFS] = i_dwell_event.handoff;
    stat_event[STAT_FALSE_ALARMS] = i_dwell_event.false_alarm;
    stat_event[STAT_UW_MISSES] = counted_end && i_burst_event.uw_miss;
    stat_event[STAT_LOCK_LOSSES] = i_dwell_event.lock_loss || i_dwell_event.reacq;
    stat_event[STAT_REACQS] = i_dwell_event.reacq;
    stat_event[STAT_BURSTS_DONE] = counted_end && i_burst_event.complete;
    stat_event[STAT_BURSTS_TRUNC]  = counted_end && (i_burst_event.truncated || i_burst_event.aborted);
    stat_event[STAT_SYMBOLS] = i_out_event.symbol;
    stat_event[STAT_DROPPED_WORDS] = i_out_event.dropped_word;
    stat_event[STAT_LOST_BURSTS] = i_out_event.lost_burst;
  end

  // Count events, clear keeps the event of its own cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      for (int s = 0; s < NUM_STATS; s++) begin
        if (stats_clear) begin
          stat_r[s] <= STAT_W'(stat_event[s]);
        end else if (stat_event[s]) begin
          stat_r[s] <= stat_r[s] + 1'b1;
        end
      end
    end
  end

  // Hold the even word and write the pair with the odd one. The pair write changes only the bytes
  // strobed since the last pair write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_low_r      <= '0;
      code_low_strb_r <= '0;
      code_write_r    <= '0;
    end else begin
      code_write_r.valid <= 1'b0;
      if (write_ok && code_access) begin
        if (!addr[2]) begin
          code_low_r      <= merge(code_low_r, i_pwdata, i_pstrb);
          code_low_strb_r <= code_low_strb_r | i_pstrb;
        end else begin
          code_write_r.valid <= 1'b1;
          code_write_r.addr  <= addr[3+:CODE_ADDR_W];
          code_write_r.data  <= {i_pwdata, code_low_r};
          code_write_r.strb  <= {i_pstrb, code_low_strb_r};
          code_low_strb_r    <= '0;
        end
      end
    end
  end

  // Read data
  always_comb begin
    status_value      = '0;
    status_value[2:0] = i_state;
    status_value[3]   = pending_r;
    status_value[4]   = i_burst_event.in_burst;
    for (int f = 0; f < NUM_FINGERS; f++) begin
      status_value[8+f]  = i_finger_status[f].active;
      status_value[12+f] = i_finger_status[f].locked;
    end
  end

  always_comb begin
    read_value = '0;
    unique case (addr)
      REG_ID:         read_value = SNF_ID;
      REG_CTRL:       read_value = {30'd0, agc_freeze_r, enable_r};
      REG_UPDATE:     read_value = {31'd0, pending_r};
      REG_STATUS:     read_value = status_value;
      REG_IRQ_STATUS: read_value = 32'(irq_status_r);
      REG_IRQ_ENABLE: read_value = 32'(irq_enable_r);
      REG_CFG_ERROR:  read_value = 32'(cfg_error_r);
      REG_AGC_GAIN:   read_value = 32'(i_agc_gain);
      REG_POWER:      read_value = i_power;
      REG_FREQ:       read_value = i_freq;
      REG_DISC:       read_value = i_finger_status[0].disc;
      REG_BURST_SEQ:  read_value = i_burst_seq;
      default: begin
        if (kind == KIND_SHADOW) begin
          read_value = read_shadow(shadow_r, addr);
        end
        for (int s = 0; s < NUM_STATS; s++) begin
          if (addr == REG_STAT_BASE + APB_ADDR_W'(4 * s)) begin
            read_value = stat_r[s];
          end
        end
      end
    endcase
  end

  // Register the read response
  // A read takes one wait state, so the decode and the multiplexer end in a
  // flop instead of running from the address port to the data port.
  logic                  read_ready_r;
  logic                  read_error_r;
  logic [APB_DATA_W-1:0] read_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ready_r <= 1'b0;
      read_error_r <= 1'b0;
      read_data_r  <= '0;
    end else begin
      read_ready_r <= read_access && !read_ready_r;
      read_error_r <= read_access && !read_ready_r && error;
      read_data_r  <= (read_access && !read_ready_r && !error) ? read_value : '0;
    end
  end

  // Inputs with no register
  logic unused;
  assign unused = ^{i_pprot, i_paddr[1:0], i_dwell_event.reacq_timeout, i_burst_event.start,
                    i_burst_event.uw_found, i_burst_event.ending};

  // Outputs
  // Writes take no wait state. Ready is low in reset and in the first access
  // cycle of a read.
  assign o_pready = i_rst_n && (i_pwrite || read_ready_r);
  assign o_pslverr = (write_access && error) || (read_error_r && read_access);
  assign o_prdata = read_data_r;
  assign o_cfg = active_r;
  assign o_cfg_update = cfg_update_r;
  assign o_cfg_pending = pending_r;
  assign o_ctrl.enable = enable_r;
  assign o_ctrl.agc_freeze = agc_freeze_r;
  assign o_ctrl.stats_clear = stats_clear;
  assign o_ctrl.nudge_valid = nudge_valid_r;
  assign o_ctrl.nudge_finger = nudge_finger_r;
  assign o_ctrl.nudge_step = nudge_step_r;
  assign o_code_write = code_write_r;
  assign o_irq = |(irq_status_r & irq_enable_r);

`ifndef SYNTHESIS
  // Assertions

  a_pready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_read_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   read_access && !read_ready_r |-> !o_pready ##1 o_pready);

  a_read_data_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_access && o_pready) |-> o_prdata == '0);

  a_error_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> i_psel && i_penable);

  a_no_shadow_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pending_r && write_access && kind == KIND_SHADOW |-> o_pslverr);

  a_code_write_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_code_write.valid |-> !enable_r);

  a_active_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cfg_update_r |-> active_r == $past(
      active_r
  ) || $past(
      !i_rst_n
  ));

  a_pending_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> check_cfg(
      shadow_r
  ) == CFG_ERR_NONE);
`endif

endmodule
