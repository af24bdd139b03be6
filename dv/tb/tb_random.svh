// Constrained-random scenarios, one per seed (+test=random_N)

// A group of engines and the communicators among them. Each group posts on its own ring from
// one thread, so linked communicators keep one common order on every rank.
class tb_random_group;
  int index;
  int ring;
  int engines[$];
  tb_comm_cfg comms[$];
  int actions;
  int max_live;
  tb_expect expects[$];
  tb_expect last_commit[int][$];
  bit shadow_written[int];
endclass

// the ranks of one collective whose bursts were answered with an error
class tb_random_hit;
  tb_coll coll;
  int ranks[$];
endclass

class tb_random;
  tb_env env;
  tb_cfg cfg;
  tb_random_group groups[$];
  int next_comm = 100;
  int large_left = 1;
  bit groups_done;
  int unsigned watchdog_default = 32'h0010_0000;
  int reset_kind;

  // FP8 sources among the collectives, on the AI build unless +fp8=0
  bit fp8;

  // AXI error responses on source and destination bursts
  bit axi_errors;
  int unsigned error_rate;
  bit errors_done;
  tb_tests_errors errors;
  tb_coll colls[$];
  tb_random_hit hits[$];
  tb_axi_burst pending[MAX_ENGINES][$];
  int seen_errors[MAX_ENGINES];

  localparam int NOISE_RING = 5;
  localparam int PEER_RING = 15;
  localparam int NOISE_SRC = PEER_BASE + 12;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    errors = new(env);
  endfunction

  static function bit owns(string name);
    return name.len() > 7 && name.substr(0, 6) == "random_";
  endfunction

  task run();
    int value;
    fp8 = cfg.ai_build;
    if ($value$plusargs("fp8=%d", value)) fp8 = value != 0;
    if (fp8 && !cfg.ai_build) begin
      tb_report::fail("+fp8=1 needs the AI build");
      return;
    end
    draw_environment();
    env.reset();
    bring_up();
    if (fp8) tb_fp8::enable(env);
    draw_groups();
    foreach (groups[g]) create_group(groups[g]);
    if (axi_errors) start_errors();

    fork
      begin
        foreach (groups[g]) begin
          automatic tb_random_group group = groups[g];
          fork
            run_group(group);
          join_none
        end
        wait fork;
        groups_done = 1'b1;
      end
      peer_phase();
      queue_pauses();
    join
    env.wait_all(400000);
    if (axi_errors) finish_errors();

    noise_phase();
    read_all_counters();
    for (int e = 0; e < env.n; e++) begin
      env.check_idle(e);
      errors.check_free(e, tb_tests_errors::PAGES, tb_tests_errors::POOL_BLOCKS_ALL,
                        "at the end of the scenario");
    end
    // +reset=0, 1 or 2 asks for no reset, a reset of every engine or one of an engine alone
    if (!$value$plusargs("reset=%d", reset_kind)) reset_kind = pick('{1, 1, 2, 2, 0, 0, 0, 0, 0, 0});
    if (reset_kind == 1) reset_phase();
    else if (reset_kind == 2 && env.n >= 2) reset_alone_phase();
  endtask

  // scenario settings

  function int pick(int values[$]);
    return values[$urandom_range(values.size()-1)];
  endfunction

  function void draw_environment();
    cfg.stall = $urandom_range(99) < 50 ? 0 : $urandom_range(5, 30);
    cfg.transport_latency = $urandom_range(20, 400);
    env.transport.latency_jitter = $urandom_range(99) < 50 ? 0 : $urandom_range(1, 200);
    cfg.read_latency = $urandom_range(40, 600);
    cfg.read_jitter = $urandom_range(0, 64);
    cfg.write_latency = $urandom_range(1, 40);
    cfg.reorder = $urandom_range(99) < 80;
    cfg.interleave = $urandom_range(99) < 70;
    for (int e = 0; e < env.n; e++) begin
      env.transport.tx_stall[e] = $urandom_range(99) < 60 ? 0 : $urandom_range(5, 40);
      env.transport.rx_gap[e]   = $urandom_range(99) < 85 ? 0 : $urandom_range(1, 3);
    end
    axi_errors = $test$plusargs("axi_errors") || $urandom_range(99) < 25;
    error_rate = $urandom_range(10, 300);
    $display("random: stall %0d latency %0d+%0d read %0d+%0d write %0d reorder %0b interleave %0b",
             cfg.stall, cfg.transport_latency, env.transport.latency_jitter, cfg.read_latency,
             cfg.read_jitter, cfg.write_latency, cfg.reorder, cfg.interleave);
    if (axi_errors) $display("random: AXI errors on %0d of 10,000 buffer bursts", error_rate);
  endfunction

  task bring_up();
    int done = 0;
    int ring_log2 = pick('{3, 4, 5, 6, 7, 7, 7});
    int holdoff = pick('{16, 64, 64, 256});
    int quiet = $urandom_range(99) < 30 ?
        2 * (cfg.transport_latency + env.transport.latency_jitter) + 600 : 4096;
    for (int e = 0; e < env.n; e++) begin
      automatic int engine = e;
      fork
        begin
          tb_sw sw = env.sw[engine];
          sw.wait_init(env.init_cycles[engine]);
          for (int r = 0; r < 3; r++) sw.ring_setup(r, ring_log2, $urandom_range(1, 4));
          sw.ring_setup(NOISE_RING, 4, $urandom_range(1, 4));
          if (engine == 0) sw.ring_setup(PEER_RING, 4, 1);
          for (int q = 0; q < 4; q++) begin
            int count = $urandom_range(99) < 50 ? 1 : $urandom_range(0, 8);
            int timer = $urandom_range(99) < 50 ? 0 : $urandom_range(100, 3000);
            bit irq_on = $urandom_range(99) < 80;
            sw.cq_setup(q, q == 3 ? 2 : $urandom_range(3, 8), count, timer, irq_on);
          end
          sw.reg_write(REG_RETRY_HOLDOFF, 32'(holdoff));
          sw.reg_write(REG_DRAIN_QUIET, 32'(quiet));
          done++;
        end
      join_none
    end
    while (done < env.n) @(posedge env.ctl.clk);
  endtask

  // engines split into up to three groups of neighbours, one to three communicators each
  function void draw_groups();
    int count = $urandom_range(1, env.n < 3 ? env.n : 3);
    int first = 0;
    for (int g = 0; g < count; g++) begin
      tb_random_group group = new();
      int left = env.n - first - (count - 1 - g);
      int size = g == count - 1 ? left : $urandom_range(1, left);
      group.index = g;
      group.ring  = g;
      for (int e = first; e < first + size; e++) group.engines.push_back(e);
      first += size;
      group.actions  = $urandom_range(99) < 25 ? $urandom_range(20, 60) : $urandom_range(6, 14);
      group.max_live = pick('{4, 16, 64});
      for (int c = $urandom_range(1, 3); c > 0; c--) group.comms.push_back(draw_comm(group));
      groups.push_back(group);
    end
  endfunction

  function void draw_settings(tb_comm_cfg cc);
    int max_window;
    cc.chunk_code = $urandom_range(0, 4);
    max_window = 256 >> cc.chunk_code;
    if (max_window > 32) max_window = 32;
    cc.window = $urandom_range(99) < 50 ? pick('{2, 4, 8}) : $urandom_range(2, max_window);
    if (cc.window > max_window) cc.window = max_window;
    cc.hd_threshold = pick('{0, 4096, 65536, 32'h7FFF_FFFF, 32'h7FFF_FFFF});
    cc.quota = pick('{0, 1, 4, 16, 16, 64});
  endfunction

  function tb_comm_cfg draw_comm(tb_random_group group);
    tb_comm_cfg cc = new();
    int members[$] = group.engines;
    int size = $urandom_range(99) < 60 ? members.size() : $urandom_range(1, members.size());
    members.shuffle();
    cc.comm   = next_comm++;
    cc.nranks = size;
    for (int rank = 0; rank < size; rank++) cc.engines.push_back(members[rank]);
    cc.ring = group.ring;
    cc.cq   = $urandom_range(0, 3);
    cc.gen  = $urandom_range(0, 255);
    draw_settings(cc);
    return cc;
  endfunction

  task create_group(tb_random_group group);
    foreach (group.comms[c]) begin
      env.create_comm(group.comms[c]);
      group.shadow_written[group.comms[c].comm] = 1'b0;
    end
  endtask

  // posting

  function void trace(tb_random_group group, tb_comm_cfg cc, string text);
    $display("[%0d] random: group %0d comm %0d gen %0d: %s", tb_cycle, group.index, cc.comm,
             cc.gen, text);
  endfunction

  task run_group(tb_random_group group);
    for (int action = 0; action < group.actions; action++) begin
      int roll = $urandom_range(99);
      tb_comm_cfg cc = group.comms[$urandom_range(group.comms.size()-1)];
      wait_live(group, group.max_live);
      if (roll < 56) collective(group, cc);
      else if (roll < 62) flood(group, cc);
      else if (roll < 68) barrier(group, cc);
      else if (roll < 78) commit(group, cc);
      else if (roll < 85) immediate(group, cc);
      else if (roll < 89) destroy_live(group, cc);
      else if (roll < 92) destroy_partial(group, cc);
      else if (roll < 96) watchdog_event(group, cc);
      else mismatch_event(group, cc);
      repeat ($urandom_range(0, 200)) @(posedge env.ctl.clk);
    end
    wait_group(group, 800000);
  endtask

  function int live_count(tb_random_group group);
    int count = 0;
    foreach (group.expects[i]) if (!group.expects[i].done) count++;
    return count;
  endfunction

  task wait_live(tb_random_group group, int limit);
    while (live_count(group) >= limit) @(posedge env.ctl.clk);
  endtask

  task wait_group(tb_random_group group, int unsigned limit);
    env.wait_expects(group.expects, limit);
    group.expects.delete();
  endtask

  function void draw_type(output dtype_e dtype, output redop_e op);
    int d;
    int o;
    if (fp8 && $urandom_range(99) < 40) begin
      dtype = $urandom_range(1) ? DT_FP8_E5M2 : DT_FP8_E4M3;
      op = redop_e'($urandom_range(2));
      return;
    end
    do begin
      d = $urandom_range(0, 7);
      o = $urandom_range(99) < 40 ? 0 : $urandom_range(0, 10);
    end while (!tb_cov::supported(
        cfg.ai_build, d, o
    ));
    dtype = dtype_e'(d);
    op = redop_e'(o);
  endfunction

  function int draw_length(tb_comm_cfg cc, int elem);
    int roll = $urandom_range(999);
    int bytes;
    int cap;
    if (roll < 350) bytes = elem * $urandom_range(1, 32);
    else if (roll < 700) bytes = $urandom_range(1, 4096);
    else if (roll < 920) bytes = $urandom_range(4096, 40000);
    else if (roll < 985) bytes = $urandom_range(40000, 160000);
    else bytes = $urandom_range(160000, 520000);
    if (large_left > 0 && cc.nranks <= 4 && roll >= 997) begin
      large_left--;
      bytes = $urandom_range(99) < 50 ? 1024 * 1024 : $urandom_range(600000, 1024 * 1024);
    end
    // With a quota of zero every early packet is refused and sent again after the holdoff, and
    // small chunks multiply that, so the length is capped in chunks. The cap draws nothing, so
    // the rest of the scenario keeps its draws.
    cap = (cc.quota == 0 ? 32 : 256) * (1024 << cc.chunk_code);
    if (bytes > cap) begin
      $display("[%0d] random: comm %0d: length %0d capped to %0d", tb_cycle, cc.comm, bytes, cap);
      bytes = cap;
    end
    bytes = bytes / elem * elem;
    return bytes < elem ? elem : bytes;
  endfunction

  task collective(tb_random_group group, tb_comm_cfg cc);
    dtype_e dtype;
    redop_e op;
    tb_coll coll;
    int elem;
    int length;
    bit in_place = $urandom_range(99) < 10;
    int src_offset = $urandom_range(99) < 50 ? 0 : $urandom_range(1, 127);
    int dst_offset = $urandom_range(99) < 50 ? 0 : $urandom_range(1, 127);
    int mode = pick('{0, 0, 1, 2});
    bit ftz = $urandom_range(1);
    draw_type(dtype, op);
    elem = tb_cov::elem_bytes(int'(dtype), int'(op));
    length = draw_length(cc, elem);
    // an FP8 vector is four times longer on the wire
    if (tb_fp8::is_fp8(dtype)) length = (length + 3) / 4;
    coll = prepare(cc, OPC_ALLREDUCE, dtype, op, length, ftz, src_offset, dst_offset, in_place,
                   mode);
    post_all(group, cc, coll);
    trace(group, cc, $sformatf(
          "seq %0d p %0d dtype %0d op %0d length %0d ftz %0b mode %0d offsets %0d %0d in place %0b",
          coll.seq,
          cc.nranks,
          dtype,
          op,
          length,
          ftz,
          mode,
          src_offset,
          dst_offset,
          in_place
          ));
  endtask

  // Small collectives and barriers, posted on one member after the other, so the first ones
  // hold contexts until the last member posts. The group's limit of live ones per engine (4, 16
  // or 64) bounds the batch, and past 64 on an engine they wait for a context.
  task flood(tb_random_group group, tb_comm_cfg cc);
    int count = group.max_live - live_count(group) / group.engines.size();
    int order[$];
    tb_coll batch[$];
    for (int i = 0; i < count; i++) begin
      tb_coll coll;
      if ($urandom_range(99) < 15) begin
        coll = env.prepare_coll(cc, OPC_BARRIER, DT_FP32, OP_SUM, 0);
      end else begin
        dtype_e dtype;
        redop_e op;
        int elem;
        draw_type(dtype, op);
        elem = tb_cov::elem_bytes(int'(dtype), int'(op));
        coll = prepare(cc, OPC_ALLREDUCE, dtype, op, elem * $urandom_range(1, 64),
                       $urandom_range(1), $urandom_range(0, 127), $urandom_range(0, 127),
                       $urandom_range(99) < 10, pick('{0, 1, 2}));
        if (axi_errors) colls.push_back(coll);
      end
      batch.push_back(coll);
    end
    for (int member = 0; member < cc.nranks; member++) order.push_back(member);
    order.shuffle();
    foreach (order[i]) begin
      foreach (batch[k]) begin
        env.post_member(cc, batch[k], order[i]);
        group.expects.push_back(batch[k].expects[order[i]]);
      end
      if (i == 0 && batch.size() != 0)
        trace(group, cc, $sformatf("flood of %0d, seq %0d to %0d", batch.size(), batch[0].seq,
                                   batch[$].seq));
      if ($urandom_range(99) < 30) repeat ($urandom_range(1, 1000)) @(posedge env.ctl.clk);
    end
  endtask

  // FP8 sources also draw their destination type
  function tb_coll prepare(tb_comm_cfg cc, opcode_e opcode, dtype_e dtype, redop_e op, int length,
                           bit ftz = 1'b0, int src_offset = 0, int dst_offset = 0,
                           bit in_place = 1'b0, int mode = 0);
    if (opcode == OPC_ALLREDUCE && tb_fp8::is_fp8(dtype))
      return tb_fp8::prepare(env, cc, dtype, op, length, 1'($urandom_range(1)), mode, src_offset,
                             dst_offset, in_place, ftz);
    return env.prepare_coll(cc, opcode, dtype, op, length, ftz, src_offset, dst_offset, in_place,
                            mode);
  endfunction

  task barrier(tb_random_group group, tb_comm_cfg cc);
    tb_coll coll = env.prepare_coll(cc, OPC_BARRIER, DT_FP32, OP_SUM, 0);
    post_all(group, cc, coll);
    trace(group, cc, $sformatf("seq %0d barrier", coll.seq));
  endtask

  // Every member posts, in a random order and now and then some cycles apart. A collective
  // meant to fail gets its statuses right at each post, before any member can complete.
  task post_all(tb_random_group group, tb_comm_cfg cc, tb_coll coll, int skip = -1,
                status_e allowed[$] = {});
    int order[$];
    if (axi_errors && !coll.barrier) colls.push_back(coll);
    for (int member = 0; member < cc.nranks; member++) if (member != skip) order.push_back(member);
    order.shuffle();
    foreach (order[i]) begin
      env.post_member(cc, coll, order[i]);
      if (allowed.size() != 0) coll.expects[order[i]].allowed = allowed;
      group.expects.push_back(coll.expects[order[i]]);
      if ($urandom_range(99) < 10) repeat ($urandom_range(1, 2000)) @(posedge env.ctl.clk);
    end
  endtask

  // A commit waits for the one before it on every member, so its shadow is never overwritten
  // before the earlier commit has taken it.
  task commit(tb_random_group group, tb_comm_cfg cc);
    int roll = $urandom_range(99);
    int old_gen = cc.gen;
    int new_gen;
    bit write_shadow = 1'b1;
    bit expect_ok;
    tb_expect commits[$];
    if (group.last_commit.exists(cc.comm)) env.wait_expects(group.last_commit[cc.comm], 200000);
    if (roll < 12) begin
      new_gen = (old_gen + $urandom_range(128, 256)) % 256;
    end else if (roll < 22) begin
      write_shadow = 1'b0;
      new_gen = (old_gen + $urandom_range(1, 127)) % 256;
    end else if (roll < 40) begin
      // ahead of the active generation but not of the one still draining
      new_gen = (old_gen + 127) % 256;
    end else begin
      new_gen = (old_gen + $urandom_range(1, 127)) % 256;
    end
    expect_ok = tb_cov::gen_ahead(old_gen, new_gen) &&
        (write_shadow || group.shadow_written[cc.comm]);
    if (expect_ok && write_shadow && $urandom_range(1)) draw_settings(cc);
    group.last_commit[cc.comm] = commits;
    foreach (cc.engines[rank]) begin
      bit refused;
      tb_expect ex;
      int e = cc.engines[rank];
      if (write_shadow) env.sw[e].shadow(cc, rank, refused);
      env.sw[e].commit(cc.ring, cc.comm, cc.cq, new_gen, ex);
      if ((ex.allowed[0] == ST_OK) != expect_ok)
        tb_report::fail($sformatf(
                        "testbench: commit of comm %0d to %0d gives status %0d, expected OK %0b",
                        cc.comm,
                        new_gen,
                        ex.allowed[0],
                        expect_ok
                        ));
      // copy the queue back whole, as Verilator cannot push onto a queue held
      // in an associative array
      commits.push_back(ex);
      group.last_commit[cc.comm] = commits;
      group.expects.push_back(ex);
    end
    trace(group, cc, $sformatf(
          "commit to %0d, shadow %0b, expect OK %0b, chunk code %0d window %0d threshold %0d quota %0d",
          new_gen,
          write_shadow,
          expect_ok,
          cc.chunk_code,
          cc.window,
          cc.hd_threshold,
          cc.quota
          ));
    if (write_shadow) group.shadow_written[cc.comm] = 1'b1;
    if (expect_ok) begin
      cc.gen = new_gen;
      group.shadow_written[cc.comm] = 1'b0;
    end
  endtask

  // commands that complete at once and take no sequence number
  task immediate(tb_random_group group, tb_comm_cfg cc);
    int e = cc.engines[$urandom_range(cc.engines.size()-1)];
    int ring = $urandom_range(1) ? cc.ring : NOISE_RING;
    erm_cmd_t cmd;
    tb_expect ex;
    case ($urandom_range(
        5
    ))
      0: cmd = env.sw[e].make_cmd(OPC_NOP, cc.comm, cc.cq);
      1: cmd = env.sw[e].make_cmd(opcode_e'(8'($urandom_range(4, 255))), cc.comm, cc.cq);
      2: begin
        int d;
        int o;
        do begin
          d = $urandom_range(0, 15);
          o = $urandom_range(0, 15);
        end while (tb_cov::supported(
            cfg.ai_build, d, o
        ) && d < 8 && o < 11 || fp8 && d inside {8, 9} && o <= 2);
        cmd = env.sw[e].make_cmd(OPC_ALLREDUCE, cc.comm, cc.cq);
        cmd.dtype = dtype_e'(d);
        cmd.op = redop_e'(o);
        cmd.length = 256;
      end
      3: begin
        cmd = env.sw[e].make_cmd(OPC_ALLREDUCE, cc.comm, cc.cq);
        cmd.dtype = cfg.ai_build ? DT_FP16 : DT_FP64;
        cmd.length = pick('{0, 3, 32'h4000_0400});
        // FP8 in place into FP32, or more than 256 MiB of FP8
        if (fp8 && $urandom_range(1)) begin
          cmd.dtype = $urandom_range(1) ? DT_FP8_E5M2 : DT_FP8_E4M3;
          cmd.length = pick('{256, 32'h1000_0001});
          cmd.reserved_flags[0] = cmd.length != 256;
          cmd.src_addr = 64'h0000_0C00_0000_0000;
          cmd.dst_addr = cmd.src_addr;
        end
      end
      4: begin
        cmd = env.sw[e].make_cmd($urandom_range(1) ? OPC_ALLREDUCE : OPC_BARRIER, 1000 + e, cc.cq);
        cmd.dtype = DT_FP32;
        cmd.length = 64;
      end
      default: begin
        cmd = env.sw[e].make_cmd(OPC_COMMIT, 1000 + e, cc.cq);
        cmd.new_gen = 8'($urandom);
      end
    endcase
    env.sw[e].post(ring, cmd, ex);
    group.expects.push_back(ex);
  endtask

  // destroys, aborts and mismatches

  task recreate(tb_random_group group, tb_comm_cfg cc);
    tb_expect commits[$];
    cc.gen = (cc.gen + $urandom_range(1, 127)) % 256;
    draw_settings(cc);
    group.last_commit.delete(cc.comm);
    foreach (cc.engines[rank]) begin
      bit refused;
      tb_expect ex;
      int e = cc.engines[rank];
      env.sw[e].shadow(cc, rank, refused);
      env.sw[e].commit(cc.ring, cc.comm, cc.cq, cc.gen, ex);
      commits.push_back(ex);
      group.last_commit[cc.comm] = commits;
      group.expects.push_back(ex);
    end
    trace(group, cc, "created again");
    group.shadow_written[cc.comm] = 1'b0;
  endtask

  task destroy_everywhere(tb_comm_cfg cc);
    int order[$];
    foreach (cc.engines[rank]) order.push_back(cc.engines[rank]);
    order.shuffle();
    foreach (order[i]) begin
      env.sw[order[i]].destroy(cc.comm);
      if ($urandom_range(1)) repeat ($urandom_range(1, 200)) @(posedge env.ctl.clk);
    end
  endtask

  // Whatever of the communicator is still running when it is destroyed may end either way.
  function void allow_abort(tb_random_group group, int comm);
    foreach (group.expects[i]) begin
      tb_expect ex = group.expects[i];
      if (ex.done || ex.coll == null || ex.coll.comm != comm) continue;
      ex.allowed = '{ST_OK, ST_ABORT_DESTROY, ST_PEER_ABORT, ST_INVALID_COMM};
    end
  endfunction

  task destroy_live(tb_random_group group, tb_comm_cfg cc);
    if (group.last_commit.exists(cc.comm)) env.wait_expects(group.last_commit[cc.comm], 200000);
    collective(group, cc);
    repeat ($urandom_range(0, 4000)) @(posedge env.ctl.clk);
    allow_abort(group, cc.comm);
    trace(group, cc, "destroy with a collective live");
    destroy_everywhere(cc);
    recreate(group, cc);
  endtask

  // Some members post and send into the pools of the others, and then the communicator goes.
  task destroy_partial(tb_random_group group, tb_comm_cfg cc);
    tb_coll coll;
    int late = $urandom_range(cc.nranks - 1);
    if (cc.nranks < 2) return;
    if (group.last_commit.exists(cc.comm)) env.wait_expects(group.last_commit[cc.comm], 200000);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4 * $urandom_range(1, 3000));
    post_all(group, cc, coll, late);
    repeat (2 * cfg.read_latency + cfg.transport_latency + $urandom_range(
        200, 2000
    ))
      @(posedge env.ctl.clk);
    allow_abort(group, cc.comm);
    trace(group, cc, $sformatf("destroy with seq %0d posted on all but rank %0d", coll.seq, late));
    destroy_everywhere(cc);
    begin
      tb_expect ex;
      int e = cc.engines[late];
      env.sw[e].post(cc.ring, coll.cmds[late], ex);
      if (ex.allowed[0] != ST_INVALID_COMM)
        tb_report::fail("testbench: a collective after the destroy is not INVALID_COMM");
      group.expects.push_back(ex);
    end
    recreate(group, cc);
  endtask

  task set_watchdog(tb_random_group group, int unsigned limit);
    foreach (group.engines[i]) env.sw[group.engines[i]].reg_write(REG_WATCHDOG_LIMIT, limit);
  endtask

  // With the group quiet, some members post and the watchdog ends them, then the rest post and
  // find the abort.
  task watchdog_event(tb_random_group group, tb_comm_cfg cc);
    tb_coll coll;
    int late = $urandom_range(cc.nranks - 1);
    tb_expect first[$];
    if (cc.nranks < 2) return;
    wait_group(group, 800000);
    set_watchdog(group, $urandom_range(2000, 6000));
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4 * $urandom_range(1, 3000));
    post_all(group, cc, coll, late, '{ST_ABORT_WATCHDOG, ST_PEER_ABORT});
    trace(group, cc, $sformatf("watchdog on seq %0d without rank %0d", coll.seq, late));
    foreach (coll.expects[rank])
      if (coll.expects[rank] != null) first.push_back(coll.expects[rank]);
    env.wait_expects(first, 100000);
    env.post_member(cc, coll, late);
    coll.expects[late].allowed = '{ST_PEER_ABORT, ST_ABORT_WATCHDOG};
    group.expects.push_back(coll.expects[late]);
    wait_group(group, 100000);
    set_watchdog(group, watchdog_default);
  endtask

  // One member posts a length one element short in the last chunk.
  task mismatch_event(tb_random_group group, tb_comm_cfg cc);
    tb_coll coll;
    int odd = $urandom_range(cc.nranks - 1);
    int length = 4 * $urandom_range(2, 3000);
    if (cc.nranks < 2) return;
    if (length % (1024 << cc.chunk_code) == 4) length += 4;
    wait_group(group, 800000);
    set_watchdog(group, 20000);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
    coll.cmds[odd].length = len_t'(length - 4);
    post_all(group, cc, coll, -1, '{ST_MISMATCH, ST_PEER_ABORT, ST_ABORT_WATCHDOG});
    trace(group, cc, $sformatf("mismatch on seq %0d at rank %0d", coll.seq, odd));
    wait_group(group, 200000);
    set_watchdog(group, watchdog_default);
  endtask

  // completion queues held back for a while, so they fill
  task queue_pauses();
    repeat ($urandom_range(
        0, 3
    )) begin
      int e = $urandom_range(env.n - 1);
      int q = $urandom_range(0, 3);
      repeat ($urandom_range(
          200, 5000
      )) begin
        if (groups_done) return;
        @(posedge env.ctl.clk);
      end
      env.sw[e].cq_paused[q] = 1'b1;
      repeat ($urandom_range(1000, 4000)) @(posedge env.ctl.clk);
      env.sw[e].cq_paused[q] = 1'b0;
    end
  endtask

  // one engine against the model for large rank counts

  function int draw_ranks();
    int k = $urandom_range(1, 12);
    int p = (1 << k) + $urandom_range(0, 2) - 1;
    if ($urandom_range(99) < 15) p = $urandom_range(3, 4096);
    if (p > 4096) p = 4096;
    return p < 2 ? 2 : p;
  endfunction

  task peer_phase();
    int count = $urandom_range(0, 2);
    for (int i = 0; i < count; i++) begin
      tb_comm_cfg cc = new();
      tb_coll coll;
      dtype_e dtype;
      redop_e op;
      int rank;
      int length;
      int elem;
      cc.comm = 800 + i;
      cc.nranks = draw_ranks();
      rank = pick('{0, 1, cc.nranks - 1, $urandom_range(cc.nranks - 1)});
      cc.peer_rank = rank;
      cc.engines.push_back(0);
      cc.ring = PEER_RING;
      cc.cq   = $urandom_range(0, 3);
      cc.gen  = $urandom_range(0, 255);
      draw_settings(cc);
      env.create_comm(cc);
      draw_type(dtype, op);
      elem   = tb_cov::elem_bytes(int'(dtype), int'(op));
      length = elem * $urandom_range(1, cc.nranks > 256 ? 512 : 4096 / elem * 4);
      coll = prepare(cc, OPC_ALLREDUCE, dtype, op, length, $urandom_range(1),
                     $urandom_range(0, 127), $urandom_range(0, 127), 1'b0, pick('{0, 1, 2}));
      env.mem[0].random_skip(coll.src[rank], length);
      env.mem[0].random_skip(coll.dst[rank], erm_dpi_coll_info(coll.model, INFO_DST_BYTES));
      env.post_member(cc, coll, 0);
      env.peer.setup(coll.model, rank, 0);
      $display("[%0d] random: peer comm %0d p %0d rank %0d dtype %0d op %0d length %0d", tb_cycle,
               cc.comm, cc.nranks, rank, dtype, op, length);
      env.wait_expects('{coll.expects[rank]}, 400000);
      if (env.peer.missing_sends() != 0)
        tb_report::fail($sformatf(
                        "comm %0d p %0d: %0d sends of rank %0d never seen",
                        cc.comm,
                        cc.nranks,
                        env.peer.missing_sends(),
                        rank
                        ));
    end
    env.peer.model = null;
  endtask

  // made-up packets that every drop counter must count

  function void expect_replies(int comm, int gen, int seq);
    tb_coll dummy = new();
    dummy.comm = comm;
    dummy.gen = gen;
    dummy.seq = seq;
    env.sb.colls[tb_scoreboard::coll_key(comm, gen, seq)] = dummy;
  endfunction

  function void inject(int dst, pkt_type_e kind, int comm, int gen, int seq, int bytes, int delay);
    tb_packet pkt = new();
    erm_hdr_t hdr = '0;
    hdr.pkt_type = kind;
    hdr.comm = comm_id_t'(comm);
    hdr.gen = gen_t'(gen);
    hdr.seq = seq_t'(seq);
    hdr.step = 1;
    hdr.dtype = DT_FP32;
    hdr.op = OP_SUM;
    hdr.src_rank = 1;
    hdr.payload_bytes = 32'(bytes);
    pkt.src = NOISE_SRC;
    pkt.set_header(hdr);
    for (int offset = 0; offset < bytes; offset += LINE_BYTES)
    pkt.add_payload('1, (bytes - offset) < LINE_BYTES ? bytes - offset : LINE_BYTES);
    expect_replies(comm, gen, seq);
    env.transport.inject(pkt, dst, cfg.transport_latency + delay);
  endfunction

  task noise_phase();
    tb_comm_cfg cc = new();
    int e = $urandom_range(env.n - 1);
    int gen = $urandom_range(0, 255);
    tb_packet pkt;
    erm_hdr_t hdr = '0;
    cc.comm = 1020;
    cc.nranks = 2;
    cc.peer_rank = 0;
    cc.engines.push_back(e);
    cc.ring  = NOISE_RING;
    cc.quota = 2;
    cc.gen   = gen;
    env.create_comm(cc);

    // two entries fill the quota, the third is refused, a repeat is a duplicate
    inject(e, PKT_DATA, cc.comm, gen, 10, 1024, 0);
    inject(e, PKT_DATA, cc.comm, gen, 10, 1024, 20);
    inject(e, PKT_DATA, cc.comm, gen, 11, 1024, 40);
    inject(e, PKT_DATA, cc.comm, gen, 12, 1024, 60);
    inject(e, PKT_DATA, cc.comm, (gen + 200) % 256, 0, 128, 80);
    inject(e, PKT_DATA, cc.comm, gen, 65000, 128, 100);
    inject(e, PKT_DATA, 1021, 1, 0, 128, 120);
    inject(e, PKT_RETRY, cc.comm, gen, 30000, 0, 140);
    for (int i = 0; i < 9; i++) inject(e, PKT_ABORT, cc.comm, gen, 100 + i, 0, 160 + i);
    hdr.pkt_type = pkt_type_e'(8'h09);
    hdr.comm = comm_id_t'(cc.comm);
    pkt = new();
    pkt.src = NOISE_SRC;
    pkt.set_header(hdr);
    env.transport.inject(pkt, e, cfg.transport_latency + 200);

    repeat (cfg.transport_latency + 2000) @(posedge env.ctl.clk);
    for (int index = 0; index < 12; index++) begin
      bit [31:0] value;
      env.sw[e].read_counter(cc.comm, index, value);
    end
    env.sw[e].destroy(cc.comm);
  endtask

  task read_all_counters();
    foreach (groups[g]) begin
      foreach (groups[g].comms[c]) begin
        tb_comm_cfg cc = groups[g].comms[c];
        foreach (cc.engines[rank]) begin
          for (int index = 0; index < 12; index++) begin
            bit [31:0] value;
            env.sw[cc.engines[rank]].read_counter(cc.comm, index, value);
          end
        end
      end
    end
  endtask

  // AXI error responses

  // Rings and queues keep answering OKAY, so every failed burst belongs to a collective. Abort
  // packets for collectives that a partner has not admitted yet can overflow its eight early
  // abort records, and such a partner then ends by the watchdog, so the watchdog is shortened.
  task start_errors();
    env.transport.log_tx = 1'b1;
    watchdog_default = 200000;
    for (int e = 0; e < env.n; e++) begin
      env.sw[e].reg_write(REG_WATCHDOG_LIMIT, watchdog_default);
      env.mem[e].error_rate  = error_rate;
      env.mem[e].error_mixed = 1'b1;
      for (int r = 0; r < N_RINGS; r++)
        if (env.sw[e].ring_on[r])
          env.mem[e].random_skip(env.sw[e].ring_base[r], 64 << env.sw[e].ring_log2[r]);
      for (int q = 0; q < N_CQ; q++)
        if (env.sw[e].cq_on[q])
          env.mem[e].random_skip(env.sw[e].cq_base[q], 16 << env.sw[e].cq_log2[q]);
    end
    fork
      while (!errors_done) begin
        name_failed_bursts();
        @(posedge env.ctl.clk);
      end
    join_none
  endtask

  function void name_failed_bursts();
    for (int e = 0; e < env.n; e++) begin
      while (seen_errors[e] < env.mem[e].error_log.size()) begin
        pending[e].push_back(env.mem[e].error_log[seen_errors[e]]);
        seen_errors[e]++;
      end
      for (int i = pending[e].size() - 1; i >= 0; i--)
        if (name_burst(e, pending[e][i])) pending[e].delete(i);
    end
    foreach (hits[i]) mark_hit(hits[i]);
  endfunction

  function bit name_burst(int e, tb_axi_burst burst);
    foreach (colls[c]) begin
      tb_coll coll = colls[c];
      foreach (coll.engines[rank]) begin
        if (coll.engines[rank] != e) continue;
        if (!env.mem[e].burst_touches(burst, coll.src[rank], coll.length) &&
            !env.mem[e].burst_touches(
                burst, coll.dst[rank], erm_dpi_coll_info(coll.model, INFO_DST_BYTES)
            ))
          continue;
        foreach (hits[i]) begin
          if (hits[i].coll != coll) continue;
          foreach (hits[i].ranks[k]) if (hits[i].ranks[k] == rank) return 1'b1;
          hits[i].ranks.push_back(rank);
          return 1'b1;
        end
        begin
          tb_random_hit hit = new();
          hit.coll = coll;
          hit.ranks.push_back(rank);
          hits.push_back(hit);
          $display("[%0d] random: engine %0d burst at %0h answered with %0d, comm %0d seq %0d rank %0d",
                   tb_cycle, e, burst.addr, burst.resp, coll.comm, coll.seq, rank);
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void allow(tb_expect ex, status_e status);
    if (!ex.allows(status)) ex.allowed.push_back(status);
  endfunction

  // A rank with a failed burst ends HOST_ERROR, or PEER_ABORT once another rank failed as
  // well. The others may end PEER_ABORT, or ABORT_WATCHDOG when their early abort record was
  // dropped, on top of what they allowed before.
  function void mark_hit(tb_random_hit hit);
    foreach (hit.coll.expects[rank]) begin
      tb_expect ex = hit.coll.expects[rank];
      bit failed = 1'b0;
      if (ex == null || ex.done) continue;
      foreach (hit.ranks[k]) if (hit.ranks[k] == rank) failed = 1'b1;
      if (failed) begin
        for (int i = ex.allowed.size() - 1; i >= 0; i--)
          if (ex.allowed[i] == ST_OK) ex.allowed.delete(i);
        allow(ex, status_e'(ST_HOST_ERROR));
        if (hit.ranks.size() > 1) allow(ex, ST_PEER_ABORT);
      end else begin
        allow(ex, ST_PEER_ABORT);
        allow(ex, ST_ABORT_WATCHDOG);
      end
    end
  endfunction

  // the error registers against the failed bursts in the order their responses came
  task finish_errors();
    name_failed_bursts();
    errors_done = 1'b1;
    for (int e = 0; e < env.n; e++) begin
      tb_axi_burst failed[$];
      env.mem[e].error_rate = 0;
      for (int i = 0; i < pending[e].size(); i++)
        tb_report::fail($sformatf(
                        "engine %0d: failed burst at %0h belongs to no collective",
                        e,
                        pending[e][i].addr
                        ));
      foreach (env.mem[e].error_log[i])
        if (env.mem[e].error_log[i].resp_cycle != 0) failed.push_back(env.mem[e].error_log[i]);
      if (failed.size() != env.mem[e].error_log.size())
        tb_report::fail($sformatf(
                        "engine %0d took no response of %0d failed bursts",
                        e,
                        env.mem[e].error_log.size() - failed.size()
                        ));
      failed.sort() with (item.resp_cycle);
      foreach (failed[i]) begin
        errors.model_error(e, tb_tests_errors::AREA_BUFFER, 0, failed[i]);
        if (failed[i].resp_cycle == failed[0].resp_cycle)
          errors.addr_candidates.push_back(failed[i].addr);
      end
      $display("random: engine %0d: %0d bursts answered with an error", e, failed.size());
      errors.check_host_err(e, "after random errors");
    end
    errors.check_no_error_bytes();
    env.transport.log_tx = 1'b0;
    env.transport.tx_log.delete();
  endtask

  // resets

  // An access presented as reset ends waits two cycles and is taken in the third. Another
  // thread may still hold the register port, and then only the access itself is checked.
  task first_cycle_access(int e);
    bit [31:0] value;
    bit [31:0] limit = 32'($urandom_range(1000, 32'hFFFFFF));
    bit at_release = !env.axil[e].busy;
    int unsigned taken;
    if ($urandom_range(1)) begin
      env.axil[e].write(REG_WATCHDOG_LIMIT, limit, 1'b1);
      taken = env.axil[e].accept_cycles;
      env.sw[e].reg_read(REG_WATCHDOG_LIMIT, value);
      if (value != limit)
        tb_report::fail($sformatf(
                        "engine %0d: write in the first cycle after reset lost, %08h", e, value));
      env.sw[e].reg_write(REG_WATCHDOG_LIMIT, watchdog_default);
    end else begin
      env.axil[e].read(REG_ID, value, 1'b1);
      taken = env.axil[e].accept_cycles;
      if (value != ID_VALUE)
        tb_report::fail($sformatf("engine %0d: ID read in the first cycle after reset %08h", e,
                                  value));
    end
    $display("[%0d] random: engine %0d access as reset ends taken after %0d cycles", tb_cycle, e,
             taken);
    if (at_release && taken != 3)
      tb_report::fail($sformatf(
                      "engine %0d: access presented as reset ends taken after %0d cycles, not 3",
                      e,
                      taken
                      ));
  endtask

  // reset with collectives running, then a short check that the engines work again
  task reset_phase();
    tb_comm_cfg cc = env.make_comm(1, env.n >= 2 ? 2 : 1);
    tb_coll coll;
    env.create_comm(cc);
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4 * $urandom_range(1000, 12000), 1'b0, 0, 0,
                   1'b0, 0, coll);
    repeat ($urandom_range(100, 3000)) @(posedge env.ctl.clk);
    $display("[%0d] random: reset of every engine", tb_cycle);
    env.reset($urandom_range(1, 20));
    first_cycle_access($urandom_range(env.n - 1));
    env.bring_up();
    env.create_comm(cc);
    env.allreduce(cc, 4 * $urandom_range(1, 3000));
  endtask

  // One member of a running collective is reset alone. The others end by the watchdog or by
  // an abort, or OK when they already had all its data, and then all run a new communicator.
  task reset_alone_phase();
    int members = $urandom_range(2, env.n);
    int first = $urandom_range(env.n - 1);
    tb_comm_cfg cc = env.make_comm(1011, members, first);
    tb_comm_cfg after = env.make_comm(1012, members, first);
    int victim_rank = $urandom_range(members - 1);
    int victim = cc.engines[victim_rank];
    int unsigned limit = $urandom_range(3000, 8000);
    int length = 4 * $urandom_range(1, 12000);
    tb_coll coll;
    tb_expect others[$];
    cc.chunk_code = $urandom_range(0, 4);
    cc.gen = $urandom_range(0, 255);
    foreach (cc.engines[rank]) env.sw[cc.engines[rank]].reg_write(REG_WATCHDOG_LIMIT, limit);
    env.create_comm(cc);
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length, 1'b0, 0, 0, 1'b0, 0, coll);
    repeat ($urandom_range(50, 4000)) @(posedge env.ctl.clk);
    foreach (coll.expects[rank]) begin
      if (rank == victim_rank) continue;
      coll.expects[rank].allowed = '{ST_OK, ST_ABORT_WATCHDOG, ST_PEER_ABORT};
      others.push_back(coll.expects[rank]);
    end
    $display("[%0d] random: reset of engine %0d alone, rank %0d of comm %0d p %0d length %0d",
             tb_cycle, victim, victim_rank, cc.comm, members, length);
    env.reset_engine(victim, $urandom_range(1, 20));
    first_cycle_access(victim);
    begin
      int unsigned cycles;
      env.sw[victim].wait_init(cycles);
      env.sw[victim].ring_setup(0, 6);
      env.sw[victim].cq_setup(0, 6);
    end
    env.wait_expects(others, 4 * limit + 200000);
    env.create_comm(after);
    env.allreduce(after, 4 * $urandom_range(1, 3000));
    foreach (cc.engines[rank])
      env.sw[cc.engines[rank]].reg_write(REG_WATCHDOG_LIMIT, watchdog_default);
    for (int e = 0; e < env.n; e++) env.check_idle(e);
  endtask
endclass
