// Quantizing front end

class tb_front_end;
  virtual tb_sample_if vif;
  tb_settings settings;
  tb_channel channel;
  longint next_index = 0;
  longint dut_count = 0;
  longint dut_offset = 0;
  // Count of the DUT's first sample after reset
  longint index_preset = 0;
  longint clipped = 0;
  longint driven = 0;
  bit done = 0;
  bit paused = 0;
  real rate;
  int file = 0;

  function new(virtual tb_sample_if vif, tb_settings settings, tb_channel channel);
    this.vif = vif;
    this.settings = settings;
    this.channel = channel;
    rate = settings.rate;
  endfunction

  function void open(string path);
    if (!settings.write_samples) return;
    file = $fopen(path, "w");
    if (file == 0) tb_log::fail($sformatf("cannot write %s", path));
  endfunction

  function void close();
    if (file != 0) $fclose(file);
    file = 0;
  endfunction

  static function int quantize(real x, ref longint clipped);
    int value = int'(x);
    if (value > SAMPLE_MAX) begin
      clipped++;
      return SAMPLE_MAX;
    end
    if (value < SAMPLE_MIN) begin
      clipped++;
      return SAMPLE_MIN;
    end
    return value;
  endfunction

  // Channel index of DUT sample index n
  function longint channel_index(longint n);
    return n + dut_offset;
  endfunction

  task run();
    real credit = 0.0;
    int sample_i, sample_q;
    vif.valid <= 1'b0;
    vif.sample_i <= '0;
    vif.sample_q <= '0;
    forever begin
      @(posedge vif.clk);

      // Count the sample the DUT takes at this edge
      if (!vif.rst_n) begin
        dut_count  = 0;
        dut_offset = next_index - index_preset;
      end else if (vif.valid) begin
        dut_count++;
      end

      // Drive the next sample when the rate allows
      credit += rate;
      if (!done && !paused && credit >= 1.0) begin
        real re, im;
        credit -= 1.0;
        channel.sample(next_index, re, im);
        sample_i = quantize(re, clipped);
        sample_q = quantize(im, clipped);
        if (file != 0) $fdisplay(file, "%0d %0d %0d", next_index, sample_i, sample_q);
        vif.valid <= 1'b1;
        vif.sample_i <= SAMPLE_BITS'(sample_i);
        vif.sample_q <= SAMPLE_BITS'(sample_q);
        next_index++;
        driven++;
        if (next_index >= channel.total_samples) done = 1;
      end else begin
        if (credit > 1.0) credit = 1.0;
        vif.valid <= 1'b0;
      end
    end
  endtask
endclass
