// The engines' surroundings and the steps every test shares
class tb_env;
  tb_cfg cfg;
  virtual tb_ctl_if ctl;
  tb_host_mem mem[MAX_ENGINES];
  tb_axil_drv axil[MAX_ENGINES];
  tb_sw sw[MAX_ENGINES];
  virtual tb_probe_if probe[MAX_ENGINES];
  tb_transport transport;
  tb_scoreboard sb;
  tb_peer peer;
  tb_cov cov;
  int n;
  int unsigned init_cycles[MAX_ENGINES];
  int bring_up_done;

  function new(tb_cfg cfg);
    this.cfg = cfg;
    n = int'(cfg.n_engines);
    sb = new(cfg);
    cov = new(cfg.ai_build);
    cov.sb = sb;
    tb_cov::current = cov;
    transport = new(cfg);
    transport.sb = sb;
    peer = new(cfg, transport);
    transport.peer = peer;
    for (int e = 0; e < MAX_ENGINES; e++) begin
      mem[e] = new(e, cfg);
      axil[e] = new(e, cfg);
      sb.mem[e] = mem[e];
      sw[e] = new(e, cfg, axil[e], mem[e], sb);
      sb.model[e] = sw[e].model;
    end
  endfunction

  function void connect(int e, virtual tb_axi_if axi_vif, virtual tb_axil_if axil_vif,
                        virtual tb_axis_if tx_vif, virtual tb_axis_if rx_vif);
    mem[e].vif = axi_vif;
    axil[e].vif = axil_vif;
    transport.tx_vif[e] = tx_vif;
    transport.rx_vif[e] = rx_vif;
  endfunction

  task start();
    for (int e = 0; e < n; e++) begin
      automatic int engine = e;
      axil[engine].idle();
      fork
        mem[engine].run();
        sw[engine].run_poller();
        sw[engine].run_irq_monitor();
      join_none
    end
    fork
      transport.run();
      peer.run();
    join_none
  endtask

  function void forget();
    sb.forget_all();
    for (int e = 0; e < MAX_ENGINES; e++) sw[e].reset_state();
  endfunction

  // Hold reset for some cycles; the first cycle after it is the one after the returning edge.
  task reset(int unsigned cycles = 16);
    @(posedge ctl.clk);
    cov.reset_seen(sb.outstanding() != 0);
    ctl.rst_n <= 1'b0;
    for (int e = 0; e < n; e++) axil[e].idle();
    repeat (cycles) @(posedge ctl.clk);
    forget();
    ctl.rst_n <= 1'b1;
  endtask

  // Reset one engine alone while the others run on. Its expectations and software state go,
  // and the transport drops what it holds to or from that engine, as a reset abandons it.
  task reset_engine(int e, int unsigned cycles = 16);
    @(posedge ctl.clk);
    ctl.engine_rst_n[e] <= 1'b0;
    axil[e].idle();
    repeat (cycles) @(posedge ctl.clk);
    // a register access cut short by the reset may still be unwinding in its caller
    while (axil[e].busy) @(posedge ctl.clk);
    sb.forget_engine(e);
    sw[e].reset_state();
    ctl.engine_rst_n[e] <= 1'b1;
  endtask

  task bring_up(int rings = 1, int ring_log2 = 6, int cq_log2 = 8);
    bring_up_done = 0;
    for (int e = 0; e < n; e++) begin
      automatic int engine = e;
      fork
        begin
          sw[engine].wait_init(init_cycles[engine]);
          for (int r = 0; r < rings; r++) sw[engine].ring_setup(r, ring_log2);
          sw[engine].cq_setup(0, cq_log2);
          bring_up_done++;
        end
      join_none
    end
    while (bring_up_done < n) @(posedge ctl.clk);
  endtask

  // the communicator on every member, then its creating commit
  task create_comm(tb_comm_cfg cc, bit wait_done = 1'b1);
    tb_expect commits[$];
    foreach (cc.engines[rank]) begin
      bit refused;
      tb_expect ex;
      int e = cc.engines[rank];
      if (cc.peer_rank >= 0) begin
        if (rank > 0) break;
        sw[e].shadow(cc, cc.peer_rank, refused);
      end else begin
        sw[e].shadow(cc, rank, refused);
      end
      sw[e].commit(cc.ring, cc.comm, cc.cq, cc.gen, ex);
      commits.push_back(ex);
    end
    if (wait_done) wait_expects(commits, 20000);
  endtask

  task wait_expects(tb_expect list[$], int unsigned limit);
    longint unsigned start = tb_cycle;
    forever begin
      bit all_done = 1'b1;
      foreach (list[i]) if (!list[i].done) all_done = 1'b0;
      if (all_done) return;
      if (tb_cycle - start > limit) begin
        foreach (list[i]) begin
          if (!list[i].done)
            tb_report::fail($sformatf(
                            "no completion for %s within %0d cycles", list[i].describe(), limit));
        end
        return;
      end
      @(posedge ctl.clk);
    end
  endtask

  task wait_all(int unsigned limit);
    longint unsigned start = tb_cycle;
    while (sb.outstanding() != 0) begin
      if (tb_cycle - start > limit) begin
        tb_report::fail($sformatf(
                        "%0d completions missing after %0d cycles", sb.outstanding(), limit));
        sb.report_outstanding();
        return;
      end
      @(posedge ctl.clk);
    end
  endtask

  // One allreduce or barrier: inputs into host memory and the commands, not yet posted
  function tb_coll prepare_coll(tb_comm_cfg cc, opcode_e opcode, dtype_e dtype, redop_e op,
                                int length, bit ftz = 1'b0, int src_offset = 0, int dst_offset = 0,
                                bit in_place = 1'b0, int mode = 0);
    int seed = int'($urandom);
    int members = cc.peer_rank >= 0 ? 1 : cc.nranks;
    bit barrier = opcode == OPC_BARRIER;
    tb_coll coll = new();
    coll.comm = cc.comm;
    coll.nranks = cc.nranks;
    coll.length = barrier ? 0 : length;
    coll.barrier = barrier;
    coll.model = erm_dpi_coll_new(
        cc.nranks,
        1024 << cc.chunk_code,
        cc.window,
        cc.hd_threshold,
        coll.length,
        int'(dtype),
        int'(op),
        int'(ftz),
        int'(barrier),
        cc.comm,
        0,
        0
    );
    for (int rank = 0; rank < cc.nranks; rank++) begin
      erm_dpi_coll_fill(coll.model, rank, seed, mode);
      coll.engines.push_back(
          cc.peer_rank >= 0 ? (rank == cc.peer_rank ? cc.engines[0] : -1) : cc.engines[rank]);
      coll.src.push_back(0);
      coll.dst.push_back(0);
      coll.dst_region.push_back(null);
      coll.expects.push_back(null);
      coll.cmds.push_back('0);
    end

    for (int member = 0; member < members; member++) begin
      int rank = cc.peer_rank >= 0 ? cc.peer_rank : member;
      int e = coll.engines[rank];
      erm_cmd_t cmd = sw[e].make_cmd(opcode, cc.comm, cc.cq);
      int bytes = length + 256;
      cmd.dtype = dtype;
      cmd.op = op;
      cmd.ftz = ftz;
      cmd.length = len_t'(length);
      coll.src[rank] = sw[e].alloc(bytes, 128) + longint'(src_offset);
      coll.dst[rank] = in_place ? coll.src[rank] : sw[e].alloc(bytes, 128) + longint'(dst_offset);
      if (!barrier) begin
        for (int offset = 0; offset < length; offset += LINE_BYTES) begin
          bit [1023:0] line;
          erm_dpi_coll_input(coll.model, rank, offset, line);
          mem[e].write_span(coll.src[rank] + longint'(offset), line,
                            (length - offset) < LINE_BYTES ? length - offset : LINE_BYTES);
        end
        cmd.src_addr = coll.src[rank];
        cmd.dst_addr = coll.dst[rank];
        coll.dst_region[rank] = mem[e].add_region(coll.dst[rank], length, cmd.user_tag, 1'b0);
      end
      coll.cmds[rank] = cmd;
    end
    cov.prepared(coll, int'(dtype), int'(op), ftz, mode, length, 1024 << cc.chunk_code, src_offset,
                 dst_offset, in_place, barrier);
    return coll;
  endfunction

  task post_member(tb_comm_cfg cc, tb_coll coll, int member);
    int rank = cc.peer_rank >= 0 ? cc.peer_rank : member;
    int e = coll.engines[rank];
    tb_expect ex;
    sw[e].post(cc.ring, coll.cmds[rank], ex);
    ex.rank = rank;
    coll.expects[rank] = ex;
    sb.note_post(coll, rank);
    if (coll.posted == 0) begin
      coll.gen = ex.gen;
      coll.seq = ex.seq;
      erm_dpi_coll_set_key(coll.model, cc.comm, ex.gen, ex.seq);
      if (ex.allowed[0] == ST_OK) sb.add_coll(coll);
    end else if (ex.seq != coll.seq || ex.gen != coll.gen) begin
      tb_report::fail($sformatf("testbench: ranks of comm %0d disagree on seq or gen", cc.comm));
    end
    coll.posted++;
    if (ex.allowed[0] == ST_OK) ex.coll = coll;
  endtask

  task start_coll(tb_comm_cfg cc, opcode_e opcode, dtype_e dtype, redop_e op, int length,
                  bit ftz = 1'b0, int src_offset = 0, int dst_offset = 0, bit in_place = 1'b0,
                  int mode = 0, output tb_coll coll);
    int members = cc.peer_rank >= 0 ? 1 : cc.nranks;
    coll = prepare_coll(cc, opcode, dtype, op, length, ftz, src_offset, dst_offset, in_place, mode);
    for (int member = 0; member < members; member++) post_member(cc, coll, member);
  endtask

  function tb_expect expect_of(tb_coll coll, int rank);
    return coll.expects[rank];
  endfunction

  task allreduce(tb_comm_cfg cc, int length, int unsigned limit = 200000, dtype_e dtype = DT_FP32,
                 redop_e op = OP_SUM, bit ftz = 1'b0, int src_offset = 0, int dst_offset = 0,
                 bit in_place = 1'b0, int mode = 0);
    tb_coll coll;
    start_coll(cc, OPC_ALLREDUCE, dtype, op, length, ftz, src_offset, dst_offset, in_place, mode,
               coll);
    wait_expects(coll.expects, limit);
    erm_dpi_coll_free(coll.model);
    coll.model = null;
  endtask

  function tb_comm_cfg make_comm(int comm, int nranks, int first_engine = 0);
    tb_comm_cfg cc = new();
    cc.comm   = comm;
    cc.nranks = nranks;
    for (int rank = 0; rank < nranks; rank++) cc.engines.push_back((first_engine + rank) % n);
    return cc;
  endfunction

  task check_idle(int e);
    bit [31:0] status;
    sw[e].reg_read(REG_STATUS, status);
    if (!status[1] || status[14:8] != 0)
      tb_report::fail($sformatf("engine %0d not idle after the test: STATUS %08h", e, status));
  endtask
endclass
