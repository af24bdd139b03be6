// Ring heads that wait for admission, and communicators created again after a destroy

class tb_tests_ports;
  tb_env env;
  tb_cfg cfg;
  tb_tests_errors errors;

  localparam int PAGES = 256;
  localparam int BLOCKS = 64;
  localparam int unsigned QUIET_AT_RESET = 4096;
  localparam int unsigned RECREATE_QUIET = 500;

  // DRAIN_QUIET as last written, and whether the test's communicator was destroyed since reset
  int unsigned quiet = QUIET_AT_RESET;
  bit destroyed;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    errors   = new(env);
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "ring_head_pages",
        "ring_head_pages_six",
        "ring_head_nops",
        "ring_head_three_rings",
        "recreate_after_pool",
        "recreate_after_admission",
        "recreate_store_ahead"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_ports tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "ring_head_pages": ring_head_pages(3);
      "ring_head_pages_six": ring_head_pages(6);
      "ring_head_nops": ring_head_nops();
      "ring_head_three_rings": ring_head_three_rings();
      "recreate_after_pool": recreate_after_pool();
      "recreate_after_admission": recreate_after_admission();
      "recreate_store_ahead": recreate_store_ahead();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  task idle(int unsigned cycles);
    repeat (cycles) @(posedge env.ctl.clk);
  endtask

  // commands into a ring without a doorbell

  // One command into the ring's next slot, told to the model, with its expected completion
  function tb_expect ring_cmd(int e, int ring, erm_cmd_t cmd);
    int mask = (1 << env.sw[e].ring_log2[ring]) - 1;
    bit [127:0] cpl_bits;
    erm_cpl_t cpl;
    int flags;
    tb_expect ex = new();
    if (((env.sw[e].ring_tail[ring] + 1) & mask) == env.sw[e].ring_head[ring])
      tb_report::fail($sformatf("testbench: ring %0d of engine %0d is full", ring, e));
    env.mem[e].write_span(
        env.sw[e].ring_base[ring] + longint'(env.sw[e].ring_tail[ring]) * CMD_BYTES, {512'd0, cmd},
        CMD_BYTES);
    flags = erm_dpi_command(env.sw[e].model, cmd, cpl_bits);
    cpl = cpl_bits;
    ex.engine = e;
    ex.tag = cmd.user_tag;
    ex.ring = ring;
    ex.cq = int'(cmd.cq);
    ex.sq_head = (env.sw[e].ring_tail[ring] + 1) & mask;
    ex.allowed.push_back(cpl.status);
    ex.seq = int'(cpl.seq);
    ex.gen = int'(cpl.gen);
    ex.gen_known = (flags & CMD_GEN_KNOWN) != 0;
    ex.rank = -1;
    env.sb.add_expect(ex);
    if (tb_cov::current != null) tb_cov::current.posted(e, cmd, ex);
    env.sw[e].ring_tail[ring] = (env.sw[e].ring_tail[ring] + 1) & mask;
    return ex;
  endfunction

  // A collective of a communicator that engine 0 alone belongs to, with its result checked
  function void ring_coll(tb_comm_cfg cc, tb_coll coll);
    tb_expect ex = ring_cmd(coll.engines[0], cc.ring, coll.cmds[0]);
    ex.rank = 0;
    coll.expects[0] = ex;
    coll.gen = ex.gen;
    coll.seq = ex.seq;
    erm_dpi_coll_set_key(coll.model, cc.comm, ex.gen, ex.seq);
    if (ex.allowed[0] == ST_OK) begin
      env.sb.add_coll(coll);
      ex.coll = coll;
    end
    coll.posted++;
  endfunction

  task doorbell(int e, int ring);
    env.sw[e].reg_write(REG_SQ_BASE + 16'(ring) * RING_STRIDE + SQ_TAIL,
                        32'(env.sw[e].ring_tail[ring]));
  endtask

  // Wait for every completion of the list; stop at the first stretch of stall_limit cycles
  // without a new one, because a ring that lost a command never ends.
  task wait_progress(tb_expect list[$], int unsigned stall_limit, string label);
    longint unsigned last_change = tb_cycle;
    int done_before = 0;
    forever begin
      int done_now = 0;
      foreach (list[i]) if (list[i].done) done_now++;
      if (done_now == list.size()) return;
      if (done_now != done_before) begin
        done_before = done_now;
        last_change = tb_cycle;
      end
      if (tb_cycle - last_change > stall_limit) begin
        tb_report::fail($sformatf(
                        "%s: %0d of %0d completions, none for %0d cycles",
                        label,
                        done_now,
                        list.size(),
                        stall_limit
                        ));
        return;
      end
      @(posedge env.ctl.clk);
    end
  endtask

  task read_ring_head(int e, int ring, output int head);
    bit [31:0] value;
    env.sw[e].reg_read(REG_SQ_BASE + 16'(ring) * RING_STRIDE + SQ_HEAD, value);
    head = int'(value[15:0]);
  endtask

  // Every command of the list completed, and SQ_HEAD of the ring is at its tail
  task check_ring(int e, int ring, tb_expect list[$], string label);
    int head;
    int missing = 0;
    foreach (list[i]) if (!list[i].done) missing++;
    read_ring_head(e, ring, head);
    $display("RING %s: ring %0d SQ_HEAD %0d, tail %0d, %0d of %0d commands without a completion",
             label, ring, head, env.sw[e].ring_tail[ring], missing, list.size());
    if (head != env.sw[e].ring_tail[ring])
      tb_report::fail(
          $sformatf(
          "%s: ring %0d SQ_HEAD %0d, expected %0d", label, ring, head, env.sw[e].ring_tail[ring]));
    if (missing != 0)
      tb_report::fail($sformatf(
                      "%s: %0d commands of ring %0d have no completion", label, missing, ring));
  endtask

  // ring_head_pages, ring_head_pages_six

  int most_live;
  int head_waits;

  // STATUS and SQ_HEAD every 100 cycles until the list is done: the live count, and how
  // often the head stood at a collective while two others held every page
  task watch_head(int ring, tb_expect list[$]);
    int base = list[0].sq_head - 1;
    most_live  = 0;
    head_waits = 0;
    forever begin
      bit [31:0] status;
      int head;
      int pending = 0;
      foreach (list[i]) if (!list[i].done) pending++;
      if (pending == 0 || tb_report::errors != 0) return;
      env.sw[0].reg_read(REG_STATUS, status);
      read_ring_head(0, ring, head);
      if (int'(status[14:8]) > most_live) most_live = int'(status[14:8]);
      if (int'(status[14:8]) == 2 && head - base >= 2 && head - base < list.size()) head_waits++;
      idle(100);
    end
  endtask

  // A p = 1 communicator with 16 KiB chunks and W = 8 reserves 128 pages for a 128 KiB
  // allreduce, so of three behind one doorbell the third waits at the ring head until the
  // first has freed its pages, and of six each later one waits in turn. Every command
  // completes once, with its sequence number in ring order and the source as its result.
  task ring_head_pages(int count);
    tb_comm_cfg cc;
    tb_coll colls[$];
    tb_expect list[$];
    string label = $sformatf("%0d collectives of 128 KiB", count);
    errors.start(1, 6, 8);
    cc = env.make_comm(20, 1);
    cc.chunk_code = CHUNK_16K;
    cc.window = 8;
    env.create_comm(cc);
    for (int i = 0; i < count; i++) begin
      tb_coll coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 128 * 1024);
      if (erm_dpi_coll_pages(coll.model, 0) != 128)
        tb_report::fail(
            $sformatf(
            "testbench: %0d pages reserved, expected 128", erm_dpi_coll_pages(coll.model, 0)));
      ring_coll(cc, coll);
      colls.push_back(coll);
      list.push_back(coll.expects[0]);
    end
    doorbell(0, cc.ring);
    fork
      wait_progress(list, 20000, label);
      watch_head(cc.ring, list);
    join
    check_ring(0, cc.ring, list, label);
    $display(
        "RING %s: at most %0d live, the head seen waiting behind two live collectives %0d times",
        label, most_live, head_waits);
    if (most_live != 2 || head_waits == 0)
      tb_report::fail($sformatf("%s: the case was missed", label));
    foreach (colls[i]) begin
      if (colls[i].expects[0].done)
        $display("RING seq %0d completed at %0d", colls[i].seq, colls[i].expects[0].done_cycle);
    end
    if (tb_report::errors != 0) return;
    errors.finish_all(100000);
  endtask

  // ring_head_nops

  // Two rings of 30 NOPs each, one doorbell each. The rings take turns, so the head of one
  // waits while the other's is taken, and host reads come back in order after 20 to 60
  // cycles (list line). Every NOP completes once, with the ring slot that follows it.
  task ring_head_nops();
    tb_expect lists[2][$];
    errors.start(2, 6, 8);
    if (!cfg.in_order || cfg.read_latency != 20 || cfg.read_jitter != 40)
      tb_report::fail("test needs +read_latency=20 +read_jitter=40 +in_order=1");
    for (int round = 0; round < 2; round++) begin
      for (int ring = 0; ring < 2; ring++) begin
        lists[ring].delete();
        for (int i = 0; i < 30; i++)
        lists[ring].push_back(ring_cmd(0, ring, env.sw[0].make_cmd(OPC_NOP, 0, 0)));
      end
      fork
        doorbell(0, 0);
        doorbell(0, 1);
      join
      wait_progress({lists[0], lists[1]}, 5000, $sformatf("NOPs, round %0d", round));
      for (int ring = 0; ring < 2; ring++)
      check_ring(0, ring, lists[ring], $sformatf("NOPs, round %0d", round));
      if (tb_report::errors != 0) return;
    end
    errors.finish_all(20000);
  endtask

  // ring_head_three_rings

  // Three rings of 100 commands, one doorbell each: allreduces of 1 to 128 KiB, barriers
  // and NOPs on one p = 1 communicator per ring. The 128 KiB heads wait for pages and the
  // others for their turn. Each ring posts to a queue of its own.
  task ring_head_three_rings();
    tb_comm_cfg comms[3];
    tb_expect lists[3][$];
    int lengths[20] = '{
        131072,
        0,
        4096,
        -1,
        16384,
        1024,
        8704,
        0,
        2048,
        512,
        32768,
        0,
        4096,
        -1,
        65536,
        1024,
        8704,
        0,
        2048,
        512
    };
    errors.start(3, 7, 8);
    for (int ring = 0; ring < 3; ring++) begin
      if (ring != 0) env.sw[0].cq_setup(ring, 7);
      comms[ring] = env.make_comm(30 + ring, 1);
      comms[ring].chunk_code = CHUNK_16K;
      comms[ring].window = 8;
      comms[ring].ring = ring;
      comms[ring].cq = ring;
      env.create_comm(comms[ring]);
    end
    for (int ring = 0; ring < 3; ring++) begin
      for (int i = 0; i < 100; i++) begin
        int length = lengths[(i+7*ring)%20];
        if (length == 0) begin
          lists[ring].push_back(ring_cmd(0, ring, env.sw[0].make_cmd(OPC_NOP, 0, ring)));
        end else begin
          tb_coll coll = env.prepare_coll(
              comms[ring],
              length < 0 ? OPC_BARRIER : OPC_ALLREDUCE,
              DT_FP32,
              OP_SUM,
              length < 0 ? 0 : length
          );
          ring_coll(comms[ring], coll);
          lists[ring].push_back(coll.expects[0]);
        end
      end
    end
    fork
      doorbell(0, 0);
      doorbell(0, 1);
      doorbell(0, 2);
    join
    wait_progress({lists[0], lists[1], lists[2]}, 20000, "three rings");
    for (int ring = 0; ring < 3; ring++) check_ring(0, ring, lists[ring], "three rings");
    if (tb_report::errors != 0) return;
    errors.finish_all(100000);
  endtask

  // communicators created again

  // The creating commit on engine 0, which must complete OK. After a destroy it waits
  // DRAIN_QUIET from its arrival at the ring head, which comes at least a read latency after
  // the doorbell. The specification gives no latest cycle, so we allow the fetch, the entry
  // write and twice DRAIN_QUIET, as a quiet time that is already running may be restarted
  // rather than cut short. On a miss the engine's state is printed and the test stops.
  task create_within(tb_comm_cfg cc, string label, output bit ok);
    tb_expect commits[$];
    tb_expect ex;
    longint unsigned rung;
    int unsigned bound = commit_bound() + (destroyed ? 2 * quiet : 0);
    errors.commit_peer(cc, commits);
    ex   = commits[0];
    rung = env.axil[0].accepted_at;
    if (ex.allowed[0] != ST_OK)
      tb_report::fail({"testbench: the model refuses the commit, ", label});
    env.wait_expects(commits, bound);
    ok = ex.done;
    if (ok) begin
      longint unsigned entry = env.mem[0].cpl_write_cycle.exists(
          ex.tag
      ) ? env.mem[0].cpl_write_cycle[ex.tag] : ex.done_cycle;
      $display("RECREATE %s: commit to generation %0d completed %0d cycles after its doorbell",
               label, cc.gen, entry - rung);
      if (destroyed && entry < rung + cfg.read_latency + quiet)
        tb_report::fail($sformatf(
                        "%s: the creating commit was written %0d cycles after its doorbell, sooner than DRAIN_QUIET %0d after its arrival",
                        label,
                        entry - rung,
                        quiet
                        ));
    end else begin
      bit [31:0] status, free;
      int head;
      env.sw[0].reg_read(REG_STATUS, status);
      env.sw[0].reg_read(tb_tests_errors::REG_FREE_COUNT, free);
      read_ring_head(0, cc.ring, head);
      tb_report::fail($sformatf(
                      "%s: the creating commit of comm %0d has no completion %0d cycles after its doorbell (STATUS %08h, FREE_COUNT %08h, SQ_HEAD %0d, tail %0d)",
                      label,
                      cc.comm,
                      bound,
                      status,
                      free,
                      head,
                      env.sw[0].ring_tail[cc.ring]
                      ));
    end
  endtask

  // a commit that waits for no drain takes the fetch and the completion write
  function int unsigned commit_bound();
    return 2 * (cfg.read_latency + cfg.read_jitter + cfg.write_latency) + 400;
  endfunction

  // STATUS idle with no context live, and FREE_COUNT at the given counts
  task check_engine(int pages, int blocks, string when);
    bit [31:0] status;
    longint unsigned start_cycle = tb_cycle;
    do env.sw[0].reg_read(REG_STATUS, status); while (!status[1] && tb_cycle - start_cycle < 5000);
    if (status != (STATUS_INIT_DONE | STATUS_IDLE))
      tb_report::fail(
          $sformatf("STATUS %08h %s, expected %08h", status, when, STATUS_INIT_DONE | STATUS_IDLE));
    errors.check_free(0, pages, blocks, when);
  endtask

  task set_quiet(int unsigned cycles);
    env.sw[0].reg_write(REG_DRAIN_QUIET, cycles);
    quiet = cycles;
  endtask

  // DESTROY on engine 0, then FREE_COUNT until it reads every page and block free
  task destroy_all_free(int comm, string label);
    longint unsigned written, effective, free_at;
    errors.destroy_timed(0, comm, PAGES, BLOCKS, written, effective, free_at);
    destroyed = 1'b1;
    if (free_at != 0)
      $display(
          "RECREATE %s: FREE_COUNT full %0d cycles after the DESTROY", label, free_at - written
      );
  endtask

  // recreate_after_pool

  // Communicator 188 has quota 0, so a partner's four 16 KiB chunks of generation g are all
  // refused. It is destroyed and created again with generation g - k and quota 64, so the
  // partner's resends of generation g are ahead of the active one and fill the pool.
  // A second destroy frees them, and a commit that creates the communicator once more must
  // complete OK, with the engine idle and every page and block free.
  task recreate_after_pool();
    tb_comm_cfg cc;
    int steps[4] = '{1, 2, 63, 126};
    int gen = 40;
    errors.start(1, 6, 8);
    env.sb.allow_unknown_packets = 1'b1;
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    set_quiet(RECREATE_QUIET);
    cc = errors.peer_comm(188, 2, 0);
    cc.chunk_code = CHUNK_16K;
    cc.window = 2;
    foreach (steps[s]) begin
      string label = $sformatf("g - %0d", steps[s]);
      tb_packet sent[$];
      int unsigned full_before, full, retried, admitted;
      bit ok;

      // the first incarnation refuses every chunk
      cc.gen   = gen;
      cc.quota = 0;
      create_within(cc, {label, ", first creation"}, ok);
      if (!ok) return;
      errors.count(0, 0, CNT_POOL_FULL, full_before);
      for (int chunk = 0; chunk < 4; chunk++) begin
        sent.push_back(errors.data_packet(PEER_BASE + 1, cc.comm, gen, 0, 1, chunk, 16384, 1));
        env.transport.inject(sent[chunk], 0, 1 + chunk);
      end
      errors.wait_taken(sent, 20000);
      errors.wait_counter(0, cc.comm, CNT_RETRY_SENT, 4, "with quota 0");
      errors.count(0, 0, CNT_POOL_FULL, full);
      if (full - full_before != 4)
        tb_report::fail(
            $sformatf(
            "%s: POOL_FULL rose by %0d with quota 0, expected 4", label, full - full_before));
      destroy_all_free(cc.comm, {label, ", first destroy"});

      // generation g is ahead of the new one, so the resends are stored
      cc.gen   = (gen - steps[s]) & 8'hFF;
      cc.quota = 64;
      create_within(cc, {label, ", second creation"}, ok);
      if (!ok) return;
      sent.delete();
      for (int chunk = 0; chunk < 4; chunk++) begin
        tb_packet pkt = errors.data_packet(PEER_BASE + 1, cc.comm, gen, 0, 1, chunk, 16384, 1);
        pkt.hdr.flags[HDR_FLAG_RESEND] = 1'b1;
        pkt.data[0][HDR_W-1:0] = pkt.hdr;
        sent.push_back(pkt);
        env.transport.inject(pkt, 0, 1 + chunk);
      end
      errors.wait_taken(sent, 20000);
      errors.wait_counter(0, cc.comm, CNT_POOL_ADMIT, 4, "after the resends");
      errors.count(0, cc.comm, CNT_RETRY_SENT, retried);
      if (retried != 0)
        tb_report::fail($sformatf("%s: RETRY_SENT %0d for the resends, expected 0", label, retried
                        ));
      errors.check_free(0, PAGES, 0, {label, " with the resends stored"});
      destroy_all_free(cc.comm, {label, ", second destroy"});
      check_engine(PAGES, BLOCKS, {label, " after the second destroy"});

      // created once more
      cc.gen   = (gen + 3) & 8'hFF;
      cc.quota = 16;
      create_within(cc, {label, ", third creation"}, ok);
      if (!ok) return;
      check_engine(PAGES, BLOCKS, {label, " after the third creation"});
      errors.count(0, cc.comm, CNT_POOL_ADMIT, admitted);
      if (admitted != 0)
        tb_report::fail($sformatf(
                        "%s: POOL_ADMIT %0d after the creation, expected 0", label, admitted));
      destroy_all_free(cc.comm, {label, ", last destroy"});
      gen = (gen + 50) & 8'hFF;
    end
    errors.finish_all(20000);
  endtask

  // recreate_after_admission

  // Communicator 193, rank 0 of two with a silent partner, gets one allreduce, and DESTROY
  // is written 0 to 150 cycles after the doorbell, so the destroy comes before, during and
  // after its admission (reads come back after a fixed latency, list line). The allreduce
  // ends INVALID_COMM or ABORT_DESTROY, and the commit that creates the communicator again
  // must complete OK after its quiet time, with the engine idle and every page free.
  task recreate_after_admission();
    tb_comm_cfg cc;
    int gen = 10;
    int invalid = 0;
    int aborted = 0;
    string outcomes = "";
    bit ok;
    errors.start(1, 6, 8);
    env.sb.allow_unknown_packets = 1'b1;
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    set_quiet(RECREATE_QUIET);
    cc = errors.peer_comm(193, 2, 0);
    cc.chunk_code = 0;
    cc.window = 2;
    cc.gen = gen;
    create_within(cc, "first creation", ok);
    if (!ok) return;
    for (int spacing = 0; spacing <= 150; spacing++) begin
      string label = $sformatf("DESTROY %0d cycles after the doorbell", spacing);
      tb_raw_coll raw;
      erm_cmd_t cmds[$];
      tb_expect list[$];
      tb_port_watch slot;
      bit [31:0] status;
      longint unsigned rung, written;
      raw = errors.prepare_raw(cc, 4096);
      slot = errors.monitor[0].watch(
          env.sw[0].ring_base[cc.ring] + longint'(env.sw[0].ring_tail[cc.ring]) * CMD_BYTES,
          CMD_BYTES
      );

      // no poll between the doorbell and the destroy, so the spacing holds
      env.sw[0].reg_write(REG_COMM_ID, 32'(cc.comm));
      env.sw[0].cq_paused[cc.cq] = 1'b1;
      while (env.axil[0].busy) @(posedge env.ctl.clk);
      cmds.push_back(raw.cmd);
      errors.post_batch(0, cc.ring, cmds, list);
      rung = env.axil[0].accepted_at;
      raw.ex = list[0];
      raw.ex.allowed = '{ST_INVALID_COMM, ST_ABORT_DESTROY};
      raw.ex.gen_known = 1'b0;
      while (tb_cycle + 1 < rung + longint'(spacing)) @(posedge env.ctl.clk);
      env.sw[0].reg_write(REG_COMM_CMD, 32'(COMM_CMD_DESTROY));
      written = env.axil[0].accepted_at;
      destroyed = 1'b1;
      env.sw[0].cq_paused[cc.cq] = 1'b0;
      env.sw[0].wait_comm_idle(status);
      erm_dpi_destroy(env.sw[0].model, cc.comm);

      gen = (gen + 1) & 8'hFF;
      cc.gen = gen;
      create_within(cc, label, ok);
      env.wait_expects(list, 5000);
      if (raw.ex.done) begin
        bit admitted = raw.ex.seen.status == ST_ABORT_DESTROY;
        if (admitted) aborted++;
        else invalid++;
        outcomes = {outcomes, admitted ? "A" : "i"};
        $display("RECREATE %s: slot read at +%0d, DESTROY accepted at +%0d, allreduce %s", label,
                 slot.first_response - rung, written - rung,
                 admitted ? "ABORT_DESTROY" : "INVALID_COMM");
        if (raw.ex.seen.gen != (admitted ? gen - 1 : 0))
          tb_report::fail(
              $sformatf("%s: allreduce completion carries generation %0d", label, raw.ex.seen.gen));
      end
      errors.monitor[0].unwatch(slot);
      if (!ok) return;
      check_engine(PAGES, BLOCKS, {label, ", after the creating commit"});
      if (tb_report::errors != 0) return;
    end
    $display("RECREATE outcomes by spacing 0 to 150 (i INVALID_COMM, A ABORT_DESTROY): %s",
             outcomes);
    if (invalid == 0 || aborted == 0)
      tb_report::fail(
          $sformatf(
          "the sweep missed the admission: %0d INVALID_COMM and %0d ABORT_DESTROY", invalid, aborted
          ));
    errors.finish_all(20000);
  endtask

  // recreate_store_ahead

  // Communicator 191, rank 0 of two with a silent partner, has an allreduce admitted at
  // generation g when it is destroyed. Created again with generation g - k, it must store
  // the partner's data packet (191, g, seq 0, step 1, chunk 0, 1 KiB), which is ahead of
  // the active generation, in one pool block, and the next destroy must free that block.
  task recreate_store_ahead();
    tb_comm_cfg cc;
    int steps[6] = '{1, 2, 17, 64, 100, 126};
    int gen = 200;
    errors.start(1, 6, 8);
    env.sb.allow_unknown_packets = 1'b1;
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    set_quiet(RECREATE_QUIET);
    cc = errors.peer_comm(191, 2, 0);
    cc.chunk_code = 0;
    cc.window = 2;
    cc.quota = 8;
    foreach (steps[s]) begin
      string label = $sformatf("g - %0d", steps[s]);
      tb_raw_coll raw;
      erm_cmd_t cmds[$];
      tb_expect list[$];
      tb_packet sent[$];
      int unsigned full_before, full, retried;
      bit ok;
      cc.gen = gen;
      create_within(cc, {label, ", first creation"}, ok);
      if (!ok) return;
      raw = errors.prepare_raw(cc, 1024);
      cmds.push_back(raw.cmd);
      errors.post_batch(0, cc.ring, cmds, list);
      raw.ex = list[0];
      raw.ex.allowed = '{ST_ABORT_DESTROY};
      errors.wait_live(0, 1, 5000);
      destroy_all_free(cc.comm, {label, ", destroy with the allreduce live"});
      env.wait_expects(list, 5000);

      cc.gen = (gen - steps[s]) & 8'hFF;
      create_within(cc, {label, ", second creation"}, ok);
      if (!ok) return;
      errors.count(0, 0, CNT_POOL_FULL, full_before);
      sent.push_back(errors.data_packet(PEER_BASE + 1, cc.comm, gen, 0, 1, 0, 1024, 1));
      env.transport.inject(sent[0], 0, 1);
      errors.wait_taken(sent, 5000);
      errors.wait_counter(0, cc.comm, CNT_POOL_ADMIT, 1, "after the packet of generation g");
      errors.count(0, cc.comm, CNT_RETRY_SENT, retried);
      errors.count(0, 0, CNT_POOL_FULL, full);
      if (retried != 0 || full != full_before)
        tb_report::fail($sformatf(
                        "%s: RETRY_SENT %0d and POOL_FULL up by %0d for the stored packet",
                        label,
                        retried,
                        full - full_before
                        ));
      check_engine(PAGES, BLOCKS - 1, {label, " with the packet stored"});
      destroy_all_free(cc.comm, {label, ", destroy with the packet stored"});
      check_engine(PAGES, BLOCKS, {label, " after the destroy"});
      if (tb_report::errors != 0) return;
      gen = (gen + 37) & 8'hFF;
    end
    errors.finish_all(20000);
  endtask
endclass
