// Top-level testbench: engine copies, host memories, transport and the selected test
// Stand-ins and checks read only what they need, and take their members' names as arguments.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off DECLFILENAME */
module tb_top;
  import erm_pkg::*;
  import tb_pkg::*;

  parameter int N_ENGINES = 8;

  logic clk;
  initial clk = 1'b0;
  logic [N_ENGINES-1:0] engine_on;
  int unsigned reset_cycles;

  virtual tb_axi_if axi_vifs[N_ENGINES];
  virtual tb_axil_if axil_vifs[N_ENGINES];
  virtual tb_axis_if tx_vifs[N_ENGINES];
  virtual tb_probe_if probe_vifs[N_ENGINES];
  virtual tb_axis_if rx_vifs[N_ENGINES];

  tb_ctl_if ctl (.clk(clk));

  always #1 clk = ~clk;

  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  // Unused engines get no clock, so the simulation does not pay for them.
  for (genvar e = 0; e < N_ENGINES; e++) begin : g_engine
    logic engine_clk;
    logic engine_rst_n;
    int unsigned engine_reset_cycles;

    assign engine_clk = clk & engine_on[e];
    assign engine_rst_n = ctl.rst_n & ctl.engine_rst_n[e];

    tb_axi_if u_axi (
        .clk  (clk),
        .rst_n(engine_rst_n)
    );
    tb_axil_if u_axil (
        .clk  (clk),
        .rst_n(engine_rst_n)
    );
    tb_axis_if u_tx (
        .clk  (clk),
        .rst_n(engine_rst_n)
    );
    tb_axis_if u_rx (
        .clk  (clk),
        .rst_n(engine_rst_n)
    );

    tb_probe_if u_probe (
        .clk  (clk),
        .rst_n(engine_rst_n)
    );

    initial begin
      axi_vifs[e]   = u_axi;
      axil_vifs[e]  = u_axil;
      tx_vifs[e]    = u_tx;
      rx_vifs[e]    = u_rx;
      probe_vifs[e] = u_probe;
    end

    // Internals for the bandwidth accounting only. No check depends on them, and a netlist
    // has none of them, so the netlist build leaves them out.
`ifndef ERM_NETLIST
    assign u_probe.tx_in_packet = u_dut.u_pkt_tx.in_packet_q;
    assign u_probe.tx_packet_host = u_dut.u_pkt_tx.packet_src_q == SRC_HOST;
    assign u_probe.tx_payload_valid = u_dut.u_pkt_tx.payload_valid;
    assign u_probe.tx_host_beat_valid = u_dut.u_pkt_tx.dma_tx_beat_valid;
    assign u_probe.tx_head_valid = u_dut.u_pkt_tx.head_valid;
    assign u_probe.tx_head_host = u_dut.u_pkt_tx.head_send.src == SRC_HOST;
    assign u_probe.tx_head_empty = u_dut.u_pkt_tx.head_send.bytes == '0;
    assign u_probe.tx_stamp_ok = u_dut.u_pkt_tx.stamp_ok;
    assign u_probe.tx_head_ready = u_dut.u_pkt_tx.head_ready;
    assign u_probe.tx_ctl_valid = u_dut.u_pkt_tx.ctl_valid;
    assign u_probe.tx_out_push = u_dut.u_pkt_tx.out_push;
    assign u_probe.tx_start_send = u_dut.u_pkt_tx.start_send;
    assign u_probe.tx_local_valid = u_dut.u_pkt_tx.local_head_valid;
    assign u_probe.tx_queued = u_dut.u_pkt_tx.queued;
    assign u_probe.scr_cmb_write = u_dut.u_scratch.cmb_scr_wr_valid;
    assign u_probe.scr_load_write = u_dut.u_scratch.dma_scr_wr_valid &&
        u_dut.u_scratch.scr_dma_wr_ready;
    assign u_probe.scr_load_refused = u_dut.u_scratch.dma_scr_wr_valid &&
        !u_dut.u_scratch.scr_dma_wr_ready;
    assign u_probe.scr_cmb_read = u_dut.u_scratch.cmb_scr_rd_valid &&
        u_dut.u_scratch.scr_cmb_rd_ready;
    assign u_probe.scr_dma_read = u_dut.u_scratch.dma_scr_rd_valid &&
        u_dut.u_scratch.scr_dma_rd_ready;
    assign u_probe.scr_dma_read_refused = u_dut.u_scratch.dma_scr_rd_valid &&
        !u_dut.u_scratch.scr_dma_rd_ready;
    assign u_probe.scr_tx_read = u_dut.u_scratch.tx_scr_rd_valid &&
        u_dut.u_scratch.scr_tx_rd_ready;
    assign u_probe.dma_tx_grant = u_dut.u_dma.u_rd_req.tx_pop;
    assign u_probe.uxp_resend_waiting = u_dut.u_uxp.u_match.holdoff_fill != '0;
    assign u_probe.uxp_drain_waiting = (u_dut.u_uxp.drain_request_q != '0) &&
        !u_dut.u_uxp.drain_push;
    assign u_probe.uxp_path_held = (u_dut.u_uxp.owner_q != u_dut.u_uxp.OWNER_NONE) ||
        u_dut.u_uxp.steer_request || u_dut.u_uxp.replay_request;
    assign u_probe.cmb_host_pending = u_dut.u_combine.host_pending;
    assign u_probe.scr_alloc_paused = u_dut.u_scratch.u_freelist.alloc_busy_q &&
        u_dut.u_scratch.u_freelist.free_busy_q;

    assign u_probe.seq_start = u_dut.u_coll_seq.u_start.start_valid &&
        u_dut.u_coll_seq.u_start.start_take;
    assign u_probe.seq_start_ctx = u_dut.u_coll_seq.u_start.start_ctx;
    assign u_probe.seq_start_base = u_dut.u_coll_seq.u_start.start_base;
    assign u_probe.seq_start_chunk = u_dut.u_coll_seq.u_start.start_chunk;
    assign u_probe.seq_free = u_dut.u_coll_seq.u_start.free_valid;
    assign u_probe.seq_free_ctx = u_dut.u_coll_seq.u_start.free_ctx;
    assign u_probe.seq_free_buf_mask = 32'(u_dut.u_coll_seq.u_start.free_buf_mask);

    assign u_probe.seq_event = u_dut.u_coll_seq.u_sched.e1_valid_q;
    assign u_probe.seq_event_kind = u_dut.u_coll_seq.u_sched.e1_evt_q.kind;
    assign u_probe.seq_event_ctx = u_dut.u_coll_seq.u_sched.e1_evt_q.ctx;
    assign u_probe.seq_event_chunk = u_dut.u_coll_seq.u_sched.base_slot.chunk;
    assign u_probe.seq_phase_old = u_dut.u_coll_seq.u_sched.base_slot.phase;
    assign u_probe.seq_phase_new = u_dut.u_coll_seq.u_sched.new_slot.phase;
    assign u_probe.seq_step_old = u_dut.u_coll_seq.u_sched.base_slot.step;
    assign u_probe.seq_step_new = u_dut.u_coll_seq.u_sched.new_slot.step;

    always_comb begin
      u_probe.seq_units   = 0;
      u_probe.seq_buffers = 0;
      for (int c = 0; c < N_CTX; c++) begin
        u_probe.seq_units += u_dut.u_coll_seq.u_start.inflight_q[c];
        u_probe.seq_buffers += $countones(u_dut.u_coll_seq.u_start.buf_busy_q[c]);
      end
    end
`endif

    erm_top u_dut (
        .clk             (engine_clk),
        .rst_n           (engine_rst_n),
        .m_axi_awid      (u_axi.awid),
        .m_axi_awaddr    (u_axi.awaddr),
        .m_axi_awlen     (u_axi.awlen),
        .m_axi_awsize    (u_axi.awsize),
        .m_axi_awburst   (u_axi.awburst),
        .m_axi_awvalid   (u_axi.awvalid),
        .m_axi_awready   (u_axi.awready),
        .m_axi_wdata     (u_axi.wdata),
        .m_axi_wstrb     (u_axi.wstrb),
        .m_axi_wlast     (u_axi.wlast),
        .m_axi_wvalid    (u_axi.wvalid),
        .m_axi_wready    (u_axi.wready),
        .m_axi_bid       (u_axi.bid),
        .m_axi_bresp     (u_axi.bresp),
        .m_axi_bvalid    (u_axi.bvalid),
        .m_axi_bready    (u_axi.bready),
        .m_axi_arid      (u_axi.arid),
        .m_axi_araddr    (u_axi.araddr),
        .m_axi_arlen     (u_axi.arlen),
        .m_axi_arsize    (u_axi.arsize),
        .m_axi_arburst   (u_axi.arburst),
        .m_axi_arvalid   (u_axi.arvalid),
        .m_axi_arready   (u_axi.arready),
        .m_axi_rid       (u_axi.rid),
        .m_axi_rdata     (u_axi.rdata),
        .m_axi_rresp     (u_axi.rresp),
        .m_axi_rlast     (u_axi.rlast),
        .m_axi_rvalid    (u_axi.rvalid),
        .m_axi_rready    (u_axi.rready),
        .s_axil_awaddr   (u_axil.awaddr),
        .s_axil_awvalid  (u_axil.awvalid),
        .s_axil_awready  (u_axil.awready),
        .s_axil_wdata    (u_axil.wdata),
        .s_axil_wstrb    (u_axil.wstrb),
        .s_axil_wvalid   (u_axil.wvalid),
        .s_axil_wready   (u_axil.wready),
        .s_axil_bresp    (u_axil.bresp),
        .s_axil_bvalid   (u_axil.bvalid),
        .s_axil_bready   (u_axil.bready),
        .s_axil_araddr   (u_axil.araddr),
        .s_axil_arvalid  (u_axil.arvalid),
        .s_axil_arready  (u_axil.arready),
        .s_axil_rdata    (u_axil.rdata),
        .s_axil_rresp    (u_axil.rresp),
        .s_axil_rvalid   (u_axil.rvalid),
        .s_axil_rready   (u_axil.rready),
        .irq             (u_axil.irq),
        .m_axis_tx_tdata (u_tx.tdata),
        .m_axis_tx_tkeep (u_tx.tkeep),
        .m_axis_tx_tlast (u_tx.tlast),
        .m_axis_tx_tuser (u_tx.tuser),
        .m_axis_tx_tvalid(u_tx.tvalid),
        .m_axis_tx_tready(u_tx.tready),
        .s_axis_rx_tdata (u_rx.tdata),
        .s_axis_rx_tkeep (u_rx.tkeep),
        .s_axis_rx_tlast (u_rx.tlast),
        .s_axis_rx_tuser (u_rx.tuser),
        .s_axis_rx_tvalid(u_rx.tvalid),
        .s_axis_rx_tready(u_rx.tready)
    );

    // no port takes a transfer while reset is held, reported once per reset
    always @(posedge clk) begin
      string active;
      active = "";
      if (engine_on[e] && !engine_rst_n && engine_reset_cycles > 1) begin
        if (u_axil.awready !== 1'b0 || u_axil.wready !== 1'b0 || u_axil.arready !== 1'b0 ||
            u_axil.bvalid !== 1'b0 || u_axil.rvalid !== 1'b0)
          active = {active, " register"};
        if (u_axi.awvalid !== 1'b0 || u_axi.wvalid !== 1'b0 || u_axi.arvalid !== 1'b0 ||
            u_axi.bready !== 1'b0 || u_axi.rready !== 1'b0)
          active = {active, " memory"};
        if (u_tx.tvalid !== 1'b0 || u_rx.tready !== 1'b0) active = {active, " transport"};
        if (u_axil.irq !== '0) active = {active, " irq"};
        if (active != "" && engine_reset_cycles == 2)
          tb_report::fail($sformatf("engine %0d ports not idle in reset:%s", e, active));
      end
    end

    always @(posedge clk) begin
      if (!engine_rst_n) engine_reset_cycles <= engine_reset_cycles + 1;
      else engine_reset_cycles <= 0;
    end
  end

  always @(posedge clk) begin
    if (!ctl.rst_n) reset_cycles <= reset_cycles + 1;
    else reset_cycles <= 0;
  end

  initial begin
    tb_cfg   cfg;
    tb_env   env;
    tb_tests tests;

    cfg = new();
    cfg.load();
    cfg.ai_build = ERM_BUILD == ERM_BUILD_AI;
    if (cfg.n_engines > N_ENGINES) begin
      tb_report::fail($sformatf("%0d engines asked for, this build has %0d", cfg.n_engines,
                                N_ENGINES));
      cfg.n_engines = N_ENGINES;
    end
    for (int e = 0; e < N_ENGINES; e++) engine_on[e] = e < int'(cfg.n_engines);
    ctl.rst_n = 1'b0;
    ctl.engine_rst_n = '1;
    reset_cycles = 0;
    #1;

    env = new(cfg);
    env.ctl = ctl;
    for (int e = 0; e < N_ENGINES; e++)
    env.connect(e, axi_vifs[e], axil_vifs[e], tx_vifs[e], rx_vifs[e]);
`ifndef ERM_NETLIST
    for (int e = 0; e < N_ENGINES; e++) env.probe[e] = probe_vifs[e];
`else
    $display("netlist: engine internals are not probed, TX cycle accounting is left out");
`endif
    tests = new(env);
    env.start();
    $display("test %s seed %0d engines %0d build %s", cfg.test_name, cfg.seed, cfg.n_engines,
             cfg.ai_build ? "AI" : "HPC");

    fork
      tests.run(cfg.test_name);
      begin
        repeat (cfg.timeout_cycles) @(posedge clk);
        tb_report::fail($sformatf("hang: test still running after %0d cycles", cfg.timeout_cycles));
      end
    join_any

    $display("cycles %0d, packets %0d, completions %0d", tb_cycle, env.transport.packets_sent,
             env.sb.completions);
    env.cov.report(cfg.test_name);
    if (tb_report::errors == 0 && tb_report::missed.size() == 0) begin
      $display("TEST %s PASS", cfg.test_name);
    end else begin
      if (tb_report::errors == 0)
        $display("TEST %s FAIL MISS %s", cfg.test_name, tb_report::missed_keys());
      else $display("TEST %s FAIL %s", cfg.test_name, tb_report::first_reason);
      if (cfg.verdict_error)
        $error(
            "test %s failed with %0d errors and %0d missed figures",
            cfg.test_name,
            tb_report::errors,
            tb_report::missed.size()
        );
    end
    $finish;
  end
endmodule
/* verilator lint_on DECLFILENAME */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on VARHIDDEN */
/* verilator lint_on UNUSEDSIGNAL */
