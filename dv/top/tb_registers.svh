// Register programming

class tb_registers;
  tb_apb_host apb;
  tb_settings settings;

  function new(tb_apb_host apb, tb_settings settings);
    this.apb = apb;
    this.settings = settings;
  endfunction

  // Load the stored code in even-odd word pairs
  task load_code(tb_code code);
    int words = (code.period + 31) / 32;
    if (words % 2) words++;
    for (int w = 0; w < words; w++) apb.write_ok(REG_CODE + 12'(4 * w), code.word(w));
  endtask

  // Write the whole shadow set from the settings
  task write_shadow(int data_symbols);
    apb.write_ok(REG_MODE, {
                 28'h0, settings.dot_disc, settings.triggered, settings.stored, settings.dqpsk});
    apb.write_ok(REG_SF, 32'(settings.sf));
    apb.write_ok(REG_CODE_PERIOD, 32'(settings.period));
    apb.write_ok(REG_LFSR_DEGREE, 32'(settings.degree));
    apb.write_ok(REG_LFSR_A_POLY, 32'(settings.poly_a));
    apb.write_ok(REG_LFSR_A_FILL, 32'(settings.fill_a));
    apb.write_ok(REG_LFSR_B_POLY, 32'(settings.poly_b));
    apb.write_ok(REG_LFSR_B_FILL, 32'(settings.fill_b));
    apb.write_ok(REG_SEARCH_CENTRE, 32'(settings.search_centre));
    apb.write_ok(REG_FLL, {
                 16'(settings.fll_dumps),
                 3'(settings.fll_steps),
                 5'(settings.fll_k2),
                 3'b000,
                 5'(settings.fll_k1)
                 });
    apb.write_ok(
        REG_ACQ, {
        4'h0, 4'(settings.in_shift), 4'h0, 12'(settings.window), 3'b000, 5'(settings.segments)});
    apb.write_ok(REG_ACQ_SCALE, {20'h0, 4'(settings.levels), 3'b000, 5'(settings.mag_shift)});
    for (int l = 0; l < 8; l++)
      apb.write_ok(REG_LEVEL_1 + 12'(4 * l), {16'(settings.thresh[l]), 6'h0, 10'(settings.dwells[l])
                   });
    apb.write_ok(REG_FINGER, {
                 8'(settings.lock_max),
                 3'b000,
                 5'(settings.dll_k2),
                 3'b000,
                 5'(settings.dll_k1),
                 2'b00,
                 6'(settings.el_offset)
                 });
    apb.write_ok(REG_DUMP, 32'(settings.dump_chips));

    // Lock threshold and dwell, when a test sets them
    if (settings.lock_thresh >= 0 || settings.lock_dwell != 4)
      apb.write_ok(REG_LOCK, {
                   16'(settings.lock_thresh >= 0 ? settings.lock_thresh : 'h01F2),
                   8'h0,
                   8'(settings.lock_dwell)
                   });
    if (settings.reacq_timeout != 64) apb.write_ok(REG_REACQ, 32'(settings.reacq_timeout));

    // Path threshold and windows, when a test sets them
    if (settings.path_thresh >= 0 || settings.path_window != 32 || settings.reacq_window != 32)
      apb.write_ok(REG_PATH, {
                   2'b00,
                   6'(settings.reacq_window),
                   2'b00,
                   6'(settings.path_window),
                   16'(settings.path_thresh >= 0 ? settings.path_thresh : 'h0A00)
                   });

    // Soft value scaling, when a test sets it, with the loop fields at their reset values
    if (settings.soft_shift >= 0)
      apb.write_ok(REG_SYMBOL, {12'h0, 4'(settings.soft_shift), 2'b00, 6'd1, 4'h0, 4'd4});
    apb.write_ok(
        REG_UW, {
        16'(settings.uw_timeout), 1'b0, 7'(settings.uw_max_err), 1'b0, 7'(settings.uw_length)});
    apb.write_ok(REG_DATA_SYMBOLS, 32'(data_symbols));
    for (int w = 0; w < 4; w++)
      apb.write_ok(REG_UW_PATTERN_0 + 12'(4 * w), settings.uw_pattern[32*w+:32]);
  endtask

  // Request an update and expect it to be legal
  task request_update();
    logic [31:0] value;
    apb.write_ok(REG_UPDATE, 32'h1 << UPDATE_REQUEST);
    apb.read_ok(REG_IRQ_STATUS, value);
    tb_log::check(!value[IRQ_CFG_ERROR], "legal configuration raised CFG_ERROR");
    // CFG_ERROR keeps the rule of the last refused set
    apb.read_ok(REG_CFG_ERROR, value);
    tb_log::check(value == settings.refused_rule, $sformatf(
                  "legal configuration left CFG_ERROR %0d", value));
  endtask

  // Request a set with another window and expect the legality rule to refuse it
  task request_refused_window(int data_symbols);
    logic [31:0] value;
    int window = settings.window;
    settings.window = settings.refused_window;
    write_shadow(data_symbols);
    settings.window = window;
    apb.write_ok(REG_UPDATE, 32'h1 << UPDATE_REQUEST);
    apb.read_ok(REG_CFG_ERROR, value);
    tb_log::check(value == settings.refused_rule, $sformatf(
                  "window %0d left CFG_ERROR %0d, expected rule %0d",
                  settings.refused_window,
                  value,
                  settings.refused_rule
                  ));
    apb.read_ok(REG_IRQ_STATUS, value);
    tb_log::check(value[IRQ_CFG_ERROR], $sformatf(
                  "window %0d did not raise IRQ_STATUS.CFG_ERROR", settings.refused_window));
    apb.read_ok(REG_STATUS, value);
    tb_log::check(!value[STATUS_UPDATE_PENDING], $sformatf(
                  "refused window %0d is pending", settings.refused_window));
    apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_CFG_ERROR);
    tb_log::note($sformatf(
                 "window %0d refused with rule %0d", settings.refused_window, settings.refused_rule
                 ));
  endtask

  // Configure a disabled channel and start it, with the stored code loaded unless told not to
  task configure_and_enable(tb_code code, int data_symbols, bit load = 1);
    logic [31:0] value;
    if (settings.stored && load) load_code(code);
    if (settings.refused_window > 0) request_refused_window(data_symbols);
    write_shadow(data_symbols);
    request_update();
    apb.read_ok(REG_STATUS, value);
    tb_log::check(!value[STATUS_UPDATE_PENDING], "update still pending on a disabled channel");
    apb.write_ok(REG_IRQ_ENABLE, 32'h0000_00FF);
    apb.write_ok(REG_CTRL, 32'h1 << CTRL_ENABLE);
  endtask

  task read_stat(logic [11:0] address, output logic [31:0] value);
    apb.read_ok(address, value);
  endtask
endclass
