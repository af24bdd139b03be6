// Register access over AXI4-Lite, one access at a time
class tb_axil_drv;
  virtual tb_axil_if vif;
  tb_cfg cfg;
  int engine;
  bit busy;
  int unsigned accept_cycles;
  // cycle of the latest write's address and data handshake
  longint unsigned accepted_at;

  // response a test expects of its next accesses, and the latest one seen
  bit [1:0] expect_resp = 2'b00;
  bit [1:0] last_resp;

  function new(int engine, tb_cfg cfg);
    this.engine = engine;
    this.cfg = cfg;
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.wstrb   <= 4'hF;
  endfunction

  task lock();
    while (busy) @(posedge vif.clk);
    busy = 1'b1;
  endtask

  // Set now_started to drive the request in the current cycle, as in the first cycle after reset.
  task write(bit [15:0] addr, bit [31:0] data, bit now_started = 1'b0);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    longint unsigned start;
    lock();
    if (!now_started) @(posedge vif.clk);
    start = tb_cycle;
    vif.awaddr  <= addr;
    vif.awvalid <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= 4'hF;
    vif.wvalid  <= 1'b1;
    vif.bready  <= !cfg.stalled();
    while (!(aw_done && w_done)) begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        idle();
        busy = 1'b0;
        return;
      end
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        vif.wvalid <= 1'b0;
      end
      if (vif.bvalid && vif.bready) begin
        tb_report::fail($sformatf("engine %0d register write response before its request", engine));
      end
      vif.bready <= !cfg.stalled();
    end
    accept_cycles = int'(tb_cycle - start);
    accepted_at = tb_cycle;
    forever begin
      if (vif.bvalid && vif.bready) break;
      @(posedge vif.clk);
      if (!vif.rst_n) break;
      if (vif.bvalid && vif.bready) break;
      vif.bready <= !cfg.stalled();
    end
    last_resp = vif.bresp;
    if (vif.bresp != expect_resp)
      tb_report::fail($sformatf(
                      "engine %0d register write %0h response %0d, expected %0d",
                      engine,
                      addr,
                      vif.bresp,
                      expect_resp
                      ));
    vif.bready <= 1'b0;
    busy = 1'b0;
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, input bit now_started = 1'b0);
    longint unsigned start;
    lock();
    if (!now_started) @(posedge vif.clk);
    start = tb_cycle;
    vif.araddr  <= addr;
    vif.arvalid <= 1'b1;
    vif.rready  <= !cfg.stalled();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        idle();
        busy = 1'b0;
        data = '0;
        return;
      end
      if (vif.arvalid && vif.arready) begin
        vif.arvalid <= 1'b0;
        break;
      end
      if (vif.rvalid && vif.rready)
        tb_report::fail($sformatf("engine %0d register read data before its request", engine));
    end
    accept_cycles = int'(tb_cycle - start);
    vif.rready <= !cfg.stalled();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) break;
      if (vif.rvalid && vif.rready) break;
      vif.rready <= !cfg.stalled();
    end
    data = vif.rdata;
    last_resp = vif.rresp;
    if (vif.rresp != expect_resp)
      tb_report::fail($sformatf(
                      "engine %0d register read %0h response %0d, expected %0d",
                      engine,
                      addr,
                      vif.rresp,
                      expect_resp
                      ));
    vif.rready <= 1'b0;
    busy = 1'b0;
  endtask
endclass
