// APB4 host

class tb_apb_host;
  virtual tb_apb_if vif;
  semaphore bus = new(1);
  int accesses = 0;
  int errors = 0;
  int max_wait = 64;

  function new(virtual tb_apb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  // One transfer with setup and access phases; waits for PREADY
  task transfer(bit write, logic [11:0] address, logic [31:0] wdata, logic [3:0] strobe,
                output logic [31:0] rdata, output bit slverr);
    int waits = 0;
    bus.get();
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= address;
    vif.pwdata <= write ? wdata : 32'h0;
    vif.pstrb <= write ? strobe : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
      waits++;
      if (waits == max_wait) break;
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    if (waits == max_wait) begin
      tb_log::fail($sformatf("APB access to 0x%03h got no PREADY in %0d cycles", address, waits));
      slverr = 1'b1;
    end
    accesses++;
    if (slverr) errors++;
    idle();
    bus.put();
  endtask

  task write(logic [11:0] address, logic [31:0] data, output bit slverr,
             input logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    transfer(1'b1, address, data, strobe, unused, slverr);
  endtask

  task read(logic [11:0] address, output logic [31:0] data, output bit slverr);
    transfer(1'b0, address, 32'h0, 4'h0, data, slverr);
  endtask

  // Write that must be accepted
  task write_ok(logic [11:0] address, logic [31:0] data, input logic [3:0] strobe = 4'hF);
    bit slverr;
    write(address, data, slverr, strobe);
    tb_log::check(!slverr, $sformatf("write 0x%08h to 0x%03h got PSLVERR", data, address));
  endtask

  task read_ok(logic [11:0] address, output logic [31:0] data);
    bit slverr;
    read(address, data, slverr);
    tb_log::check(!slverr, $sformatf("read of 0x%03h got PSLVERR", address));
  endtask
endclass
