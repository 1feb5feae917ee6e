// AXI4-Stream sink

class tb_axis_sink;
  virtual tb_axis_if vif;
  mailbox #(stream_word_t) words = new();
  int ready_percent = 100;
  bit stalled = 0;
  longint received = 0;
  longint cycle = 0;

  function new(virtual tb_axis_if vif, int ready_percent);
    this.vif = vif;
    this.ready_percent = ready_percent;
  endfunction

  task run();
    stream_word_t held;
    bit waiting = 0;
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      cycle++;

      // Nothing is transferred in reset
      if (vif.rst_n !== 1'b1) begin
        waiting = 0;
        vif.tready <= stalled ? 1'b0 : 1'b1;
        continue;
      end

      // Check that a stalled word holds still
      if (waiting) begin
        tb_log::check(vif.tvalid === 1'b1, "TVALID dropped before the word was taken");
        tb_log::check(
            vif.tdata === held.data && vif.tkeep === held.keep && vif.tlast === held.last
                      && vif.tuser === held.user,
            "stream word changed while stalled");
      end

      // Take or hold the word at this edge
      waiting = 0;
      if (vif.tvalid === 1'b1) begin
        held.data  = vif.tdata;
        held.keep  = vif.tkeep;
        held.last  = vif.tlast;
        held.user  = vif.tuser;
        held.cycle = cycle;
        if (vif.tready === 1'b1) begin
          words.put(held);
          received++;
        end else waiting = 1;
      end

      // Draw the next ready
      if (stalled) vif.tready <= 1'b0;
      else if (ready_percent >= 100) vif.tready <= 1'b1;
      else vif.tready <= (($urandom % 100) < ready_percent);
    end
  endtask

  // Forget the protocol state across a reset
  function void reset();
    stream_word_t dropped;
    while (words.try_get(
        dropped
    ) > 0) begin
    end
  endfunction
endclass
