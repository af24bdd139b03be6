// Host software of one engine: rings, completion queues, communicators

// Membership and settings of one communicator, as every member programs it
class tb_comm_cfg;
  int comm;
  int nranks;
  int engines[$];
  int chunk_code = 0;
  int window = 8;
  int hd_threshold = 32'h7FFF_FFFF;
  int quota = 16;
  int ring = 0;
  int cq = 0;
  int gen = 1;
  // for a communicator played by the peer model: the engine's own rank
  int peer_rank = -1;

  function int pow2_floor();
    int q = 1;
    while (q * 2 <= nranks) q *= 2;
    return q;
  endfunction

  function int survivor_rank(int survivor);
    int folded = nranks - pow2_floor();
    return survivor < folded ? 2 * survivor : survivor + folded;
  endfunction

  // connection handles of a rank: slot 0 fold partner, slot 1 + k partner at survivor distance 2^k
  function bit [207:0] handles_of(int rank);
    bit [207:0] handles = '0;
    int folded = nranks - pow2_floor();
    int survivor;
    int self = peer_rank >= 0 ? engines[0] : engines[rank];
    if (rank < 2 * folded) handles[15:0] = peer_handle(rank, rank ^ 1, 0, self);
    if (rank < 2 * folded && rank[0]) return handles;
    survivor = rank < 2 * folded ? rank / 2 : rank - folded;
    for (int k = 0; (1 << k) < pow2_floor(); k++) begin
      handles[16*(k+1)+:16] = peer_handle(rank, survivor_rank(survivor ^ (1 << k)), k + 1, self);
    end
    return handles;
  endfunction

  function handle_t peer_handle(int rank, int partner, int slot, int self);
    if (peer_rank >= 0) return make_handle(self, PEER_BASE + slot);
    return make_handle(self, engines[partner]);
  endfunction

  function int rank_of(int engine);
    foreach (engines[i]) if (engines[i] == engine) return i;
    return -1;
  endfunction
endclass

class tb_sw;
  int engine;
  tb_cfg cfg;
  tb_axil_drv axil;
  tb_host_mem mem;
  tb_scoreboard sb;
  chandle model;

  longint unsigned next_addr;
  longint unsigned tag_count;
  int comm_id;

  longint unsigned ring_base[N_RINGS];
  int ring_log2[N_RINGS];
  int ring_tail[N_RINGS];
  int ring_head[N_RINGS];
  bit ring_on[N_RINGS];

  longint unsigned cq_base[N_CQ];
  int cq_log2[N_CQ];
  int cq_head[N_CQ];
  int cq_tail_seen[N_CQ];
  bit cq_phase[N_CQ];
  bit cq_on[N_CQ];
  bit cq_paused[N_CQ];
  tb_region cq_region[N_CQ];
  int unsigned cq_consumed[N_CQ];
  int unsigned tail_passes[N_CQ][int];
  int unsigned irq_count[N_CQ];
  longint unsigned irq_cycles[N_CQ][$];
  bit irq_enabled[N_CQ];
  int unsigned polls;

  function new(int engine, tb_cfg cfg, tb_axil_drv axil, tb_host_mem mem, tb_scoreboard sb);
    this.engine = engine;
    this.cfg = cfg;
    this.axil = axil;
    this.mem = mem;
    this.sb = sb;
    model = erm_dpi_engine_new(int'(cfg.ai_build));
    reset_state();
  endfunction

  // everything the engine forgets at reset
  function void reset_state();
    next_addr = 64'h0000_0A00_0000_0000 + (longint'(engine) << 32) +
        (longint'($urandom_range(255)) << 12);
    comm_id = 0;
    foreach (ring_on[r]) begin
      ring_on[r]   = 1'b0;
      ring_tail[r] = 0;
      ring_head[r] = 0;
    end
    foreach (cq_on[q]) begin
      if (cq_region[q] != null) mem.remove_region(cq_region[q]);
      cq_region[q] = null;
      cq_on[q] = 1'b0;
      cq_paused[q] = 1'b0;
      cq_consumed[q] = 0;
      irq_count[q] = 0;
      irq_cycles[q].delete();
      irq_enabled[q] = 1'b0;
    end
    erm_dpi_engine_reset(model);
  endfunction

  function longint unsigned alloc(int unsigned bytes, int unsigned align);
    longint unsigned addr = next_addr;
    if (align > 1) addr = (addr + align - 1) / align * align;
    next_addr = addr + bytes + 64 + $urandom_range(200);
    return addr;
  endfunction

  function longint unsigned new_tag();
    tag_count++;
    return (longint'(engine + 1) << 56) | (longint'($urandom_range(255)) << 40) | tag_count;
  endfunction

  task reg_write(bit [15:0] addr, bit [31:0] data);
    axil.write(addr, data);
    if (addr == REG_COMM_ID) comm_id = int'(data[9:0]);
    if (addr == REG_COMM_CMD && data[1:0] == COMM_CMD_DESTROY) sb.destroyed(engine, comm_id);
    if (addr == REG_DRAIN_QUIET && tb_cov::current != null)
      tb_cov::current.drain_quiet[engine] = data;
  endtask

  task reg_read(bit [15:0] addr, output bit [31:0] data);
    axil.read(addr, data);
  endtask

  task wait_init(output int unsigned cycles);
    bit [31:0] status;
    longint unsigned start = tb_cycle;
    cycles = 0;
    repeat (200) begin
      reg_read(REG_STATUS, status);
      if ((status & STATUS_INIT_DONE) != 0) begin
        cycles = int'(tb_cycle - start);
        return;
      end
      repeat (4) @(posedge axil.vif.clk);
    end
    tb_report::fail($sformatf("engine %0d: STATUS.INIT_DONE never set", engine));
  endtask

  task read_counter(int comm, int index, output bit [31:0] value);
    reg_write(REG_CNT_SEL, (32'(index) << 16) | 32'(comm));
    reg_read(REG_CNT_DATA, value);
    if (tb_cov::current != null) tb_cov::current.counter_read(engine, comm, index, value);
  endtask

  // rings and queues
  task ring_setup(int ring, int log2, int weight = 1);
    bit [15:0] regs = REG_SQ_BASE + 16'(ring) * RING_STRIDE;
    ring_log2[ring] = log2;
    ring_base[ring] = alloc(64 << log2, 64);
    mem.fill(ring_base[ring], 64 << log2, 8'hEE);
    reg_write(regs + SQ_BASE_LO, ring_base[ring][31:0]);
    reg_write(regs + SQ_BASE_HI, ring_base[ring][63:32]);
    reg_write(regs + SQ_SIZE, 32'(log2));
    reg_write(regs + SQ_WEIGHT, 32'(weight));
    reg_write(regs + SQ_CTRL, 32'h1);
    ring_tail[ring] = 0;
    ring_head[ring] = 0;
    ring_on[ring]   = 1'b1;
  endtask

  task cq_setup(int cq, int log2, int mod_count = 1, int mod_timer = 0, bit irq_on = 1'b1);
    bit [15:0] regs = REG_CQ_BASE + 16'(cq) * RING_STRIDE;
    cq_log2[cq] = log2;
    cq_base[cq] = alloc(16 << log2, 16);
    mem.fill(cq_base[cq], 16 << log2, 8'h00);
    if (cq_region[cq] != null) mem.remove_region(cq_region[cq]);
    cq_region[cq] = mem.add_region(cq_base[cq], 16 << log2, 0, 1'b1);
    reg_write(regs + CQ_BASE_LO, cq_base[cq][31:0]);
    reg_write(regs + CQ_BASE_HI, cq_base[cq][63:32]);
    reg_write(regs + CQ_SIZE, 32'(log2));
    reg_write(regs + CQ_MOD, (32'(mod_timer) << 16) | 32'(mod_count));
    reg_write(regs + CQ_CTRL, {30'd0, irq_on, 1'b1});
    cq_head[cq] = 0;
    cq_tail_seen[cq] = 0;
    tail_passes[cq].delete();
    cq_phase[cq] = 1'b1;
    cq_on[cq] = 1'b1;
    irq_enabled[cq] = irq_on;
    if (tb_cov::current != null) tb_cov::current.queue_setup(engine, cq, mod_count, mod_timer);
  endtask

  // Write the command into the ring, tell the model, ring the tail doorbell.
  task post(int ring, erm_cmd_t cmd, output tb_expect ex);
    int mask = (1 << ring_log2[ring]) - 1;
    bit [15:0] regs = REG_SQ_BASE + 16'(ring) * RING_STRIDE;
    bit [127:0] cpl_bits;
    erm_cpl_t cpl;
    int flags;
    bit [31:0] head;
    while (((ring_tail[ring] + 1) & mask) == ring_head[ring]) begin
      reg_read(regs + SQ_HEAD, head);
      ring_head[ring] = int'(head[15:0]);
      if (((ring_tail[ring] + 1) & mask) == ring_head[ring]) repeat (32) @(posedge axil.vif.clk);
    end
    mem.write_span(ring_base[ring] + longint'(ring_tail[ring]) * CMD_BYTES, {512'd0, cmd},
                   CMD_BYTES);
    flags = erm_dpi_command(model, cmd, cpl_bits);
    cpl = cpl_bits;
    ex = new();
    ex.engine = engine;
    ex.tag = cmd.user_tag;
    ex.ring = ring;
    ex.cq = int'(cmd.cq);
    ex.sq_head = (ring_tail[ring] + 1) & mask;
    ex.allowed.push_back(cpl.status);
    ex.seq = int'(cpl.seq);
    ex.gen = int'(cpl.gen);
    ex.gen_known = (flags & CMD_GEN_KNOWN) != 0;
    ex.rank = -1;
    sb.add_expect(ex);
    if (tb_cov::current != null) tb_cov::current.posted(engine, cmd, ex);
    ring_tail[ring] = (ring_tail[ring] + 1) & mask;
    reg_write(regs + SQ_TAIL, 32'(ring_tail[ring]));
  endtask

  function erm_cmd_t make_cmd(opcode_e opcode, int comm, int cq);
    erm_cmd_t cmd = '0;
    cmd.opcode = opcode;
    cmd.comm = comm_id_t'(comm);
    cmd.cq = cq_id_t'(cq);
    cmd.user_tag = new_tag();
    return cmd;
  endfunction

  // communicators
  task shadow(tb_comm_cfg cc, int rank, output bit refused);
    bit [207:0] handles = cc.handles_of(rank);
    bit [31:0] status;
    int model_refused;
    reg_write(REG_COMM_ID, 32'(cc.comm));
    reg_write(REG_STAGE_NRANKS, 32'(cc.nranks));
    reg_write(REG_STAGE_RANK, 32'(rank));
    reg_write(REG_STAGE_CHUNK, 32'(cc.chunk_code));
    reg_write(REG_STAGE_WINDOW, 32'(cc.window));
    reg_write(REG_STAGE_HD_THRESH, 32'(cc.hd_threshold));
    reg_write(REG_STAGE_QUOTA, 32'(cc.quota));
    for (int i = 0; i < 7; i++) reg_write(REG_STAGE_HANDLE + 16'(4 * i), handles[32*i+:32]);
    reg_write(REG_COMM_CMD, 32'(COMM_CMD_SHADOW));
    wait_comm_idle(status);
    refused = status[1];
    if (!refused && tb_cov::current != null) tb_cov::current.shadowed(engine, cc.comm, cc.quota);
    model_refused = erm_dpi_shadow(
        model,
        cc.comm,
        cc.nranks,
        rank,
        cc.chunk_code,
        cc.window,
        cc.hd_threshold,
        cc.quota,
        handles
    );
    if (refused != (model_refused != 0))
      tb_report::fail($sformatf(
                      "engine %0d comm %0d: shadow write refused %0b, expected %0b",
                      engine,
                      cc.comm,
                      refused,
                      model_refused != 0
                      ));
  endtask

  task wait_comm_idle(output bit [31:0] status);
    repeat (100) begin
      reg_read(REG_COMM_STATUS, status);
      if (!status[0]) return;
    end
    tb_report::fail($sformatf("engine %0d: COMM_STATUS busy for 100 reads", engine));
  endtask

  task destroy(int comm);
    bit [31:0] status;
    if (tb_cov::current != null) tb_cov::current.destroyed(engine, comm);
    reg_write(REG_COMM_ID, 32'(comm));
    reg_write(REG_COMM_CMD, 32'(COMM_CMD_DESTROY));
    wait_comm_idle(status);
    erm_dpi_destroy(model, comm);
  endtask

  task commit(int ring, int comm, int cq, int new_gen, output tb_expect ex);
    erm_cmd_t cmd = make_cmd(OPC_COMMIT, comm, cq);
    cmd.new_gen = gen_t'(new_gen);
    post(ring, cmd, ex);
  endtask

  // completion polling with the phase bit, then the head doorbell
  task run_poller();
    forever begin
      repeat (cfg.poll_interval) @(posedge axil.vif.clk);
      if (!axil.vif.rst_n) continue;
      polls++;
      for (int q = 0; q < N_CQ; q++) begin
        if (cq_on[q] && !cq_paused[q]) poll_queue(q);
      end
    end
  endtask

  task poll_queue(int q);
    int mask = (1 << cq_log2[q]) - 1;
    int consumed = 0;
    bit [31:0] tail;
    forever begin
      erm_cpl_t entry = mem.read_span(
          cq_base[q] + longint'(cq_head[q]) * CPL_BYTES
      ) [CPL_BYTES*8-1:0];
      if (entry.phase != cq_phase[q]) break;
      sb.completion(engine, q, entry);
      cq_head[q] = (cq_head[q] + 1) & mask;
      if (cq_head[q] == 0) cq_phase[q] = !cq_phase[q];
      cq_consumed[q]++;
      consumed++;
    end
    if (consumed == 0) return;
    if (tb_cov::current != null) tb_cov::current.queue_drained(consumed, 1 << cq_log2[q]);
    reg_write(REG_CQ_BASE + 16'(q) * RING_STRIDE + CQ_HEAD, 32'(cq_head[q]));

    // Every entry that CQ_TAIL newly shows has its write response. Software consumes by phase,
    // so the slot may already be written again for the next pass; we count the responses per
    // slot against the times CQ_TAIL passed it instead of looking at the bytes.
    reg_read(REG_CQ_BASE + 16'(q) * RING_STRIDE + CQ_TAIL, tail);
    for (int i = cq_tail_seen[q]; i != int'(tail[15:0]); i = (i + 1) & mask) begin
      int unsigned passes = tail_passes[q].exists(i) ? tail_passes[q][i] + 1 : 1;
      int unsigned acks = cq_region[q].slot_acks.exists(i) ? cq_region[q].slot_acks[i] : 0;
      tail_passes[q][i] = passes;
      if (acks < passes) begin
        tb_report::fail($sformatf(
                        "engine %0d queue %0d: CQ_TAIL %0d shows entry %0d before its write response",
                        engine,
                        q,
                        tail[15:0],
                        i
                        ));
        break;
      end
    end
    cq_tail_seen[q] = int'(tail[15:0]) & mask;
  endtask

  task run_irq_monitor();
    forever begin
      @(posedge axil.vif.clk);
      if (!axil.vif.rst_n) continue;
      for (int q = 0; q < N_CQ; q++) begin
        if (axil.vif.irq[q] === 1'b1) begin
          irq_count[q]++;
          irq_cycles[q].push_back(tb_cycle);
          if (tb_cov::current != null) tb_cov::current.irq(engine, q);
          if (!irq_enabled[q])
            tb_report::fail($sformatf("engine %0d irq %0d with its interrupt disabled", engine, q));
        end
      end
    end
  endtask
endclass
