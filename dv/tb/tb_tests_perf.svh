// Performance tests: per-step turnaround, bandwidth and reconfiguration under load

// one commit on one engine, and the collectives of its communicator posted before it
class tb_perf_commit;
  int engine;
  int rank;
  tb_expect ex;
  tb_port_watch slot;
  longint unsigned fetched;
  tb_coll earlier[$];
  bit settled;
endclass

// one context that a destroy may abort, and the AXI responses for its buffers
class tb_perf_abort;
  int event_index;
  int engine;
  tb_expect ex;
  longint unsigned destroyed;
  longint unsigned effective;
  tb_port_watch src;
  tb_port_watch dst;
  longint unsigned last_response;
  longint unsigned last_request;
  bit settled;
endclass

// a communicator that commits and destroys hit, with its collectives not yet done
class tb_perf_busy;
  tb_comm_cfg cc;
  tb_coll live[$];
  tb_expect commits[$];

  // a destroy waits until its collective has read its source on the members that hold it
  int destroy_event = -1;
  tb_port_watch loaded[$];
  longint unsigned destroy_start;
endclass

class tb_tests_perf;
  tb_env env;
  tb_cfg cfg;
  tb_port_monitor monitor[MAX_ENGINES];

  localparam int unsigned TURNAROUND_TARGET = 32;
  localparam int unsigned PAYLOAD_TARGET_PERCENT = 90;
  localparam int unsigned COMMIT_STALL_TARGET = 16;
  localparam int unsigned DESTROY_TARGET = 512;
  localparam bit [15:0] REG_FREE_COUNT = 16'h0090;

  // the last reconfig destroy, which has FREE_COUNT to come back to full
  longint unsigned free_destroyed;
  longint unsigned free_cycle;

  // turnaround samples
  int unsigned direct_max;
  int unsigned direct_count;
  int unsigned pool_max;
  int unsigned pool_count;
  int unsigned pool_partner_max;
  int unsigned writeback_max;
  int unsigned writeback_count;
  int unsigned completion_max;

  // FP8 variants: source type, narrowed destination and source bytes. 128 source bytes are
  // four FP32 lines on the wire, and every packet of up to four lines is sampled.
  bit fp8;
  int unsigned sample_bytes = LINE_BYTES;
  dtype_e fp8_types[4] = '{DT_FP8_E4M3, DT_FP8_E5M2, DT_FP8_E5M2, DT_FP8_E4M3};
  bit fp8_narrow[4] = '{1'b1, 1'b0, 1'b1, 1'b0};
  int fp8_lengths[4] = '{128, 128, 32, 128};

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    for (int e = 0; e < MAX_ENGINES; e++)
      monitor[e] = new(e, env.transport.tx_vif[e], env.transport.rx_vif[e], env.mem[e].vif);
  endfunction

  static function bit has_prefix(string name, string prefix);
    return name.len() >= prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
  endfunction

  static function bit owns(string name);
    return has_prefix(name, "turnaround") || has_prefix(name, "bandwidth") ||
        has_prefix(name, "reconfig");
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_perf tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    for (int e = 0; e < env.n; e++) begin
      automatic int engine = e;
      fork
        monitor[engine].run();
      join_none
    end
    fp8 = has_prefix(name, "turnaround_fp8");
    if (has_prefix(name, "turnaround")) turnaround();
    else if (has_prefix(name, "bandwidth")) bandwidth(name);
    else reconfig();
  endtask

  function int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  task standard_start();
    env.reset();
    env.bring_up();
  endtask

  // +ranks=P: engines up to +engines, the peer model playing every other rank above that
  task turnaround();
    int nranks = plusarg_int("ranks", 2);
    standard_start();
    if (fp8) begin
      if (!cfg.ai_build) begin
        tb_report::fail("test needs the AI build");
        return;
      end
      tb_fp8::enable(env);
      sample_bytes = 4 * LINE_BYTES;
    end
    if (nranks <= env.n) turnaround_engines(nranks);
    else turnaround_peer(nranks);

    if (nranks == 1) begin
      $display("TURNAROUND p=1 no step");
      return;
    end
    if (nranks == 2) begin
      $display("TURNAROUND p=2 write-back max %0d cycles over %0d samples, target %0d",
               writeback_max, writeback_count, TURNAROUND_TARGET);
      $display("TURNAROUND p=2 completion write max %0d cycles (information)", completion_max);
      if (writeback_count == 0) tb_report::fail("no write-back sample");
      if (writeback_max > TURNAROUND_TARGET)
        tb_report::miss("turnaround_writeback", $sformatf("%0d", writeback_max), TURNAROUND_TARGET);
      return;
    end
    $display(
        "TURNAROUND p=%0d direct max %0d over %0d samples, pool max %0d over %0d samples, target %0d",
        nranks, direct_max, direct_count, pool_max, pool_count, TURNAROUND_TARGET);
    if (pool_count != 0)
      $display(
          "TURNAROUND p=%0d pool max %0d from the step partner's beat alone (information)",
          nranks,
          pool_partner_max
      );
    $display("TURNAROUND p=%0d write-back max %0d, completion write max %0d (information)", nranks,
             writeback_max, completion_max);
    if (direct_count + pool_count == 0) tb_report::fail("no turnaround sample");
    if (direct_max > TURNAROUND_TARGET)
      tb_report::miss("turnaround_direct", $sformatf("%0d", direct_max), TURNAROUND_TARGET);
    if (pool_max > TURNAROUND_TARGET)
      tb_report::miss("turnaround_pool", $sformatf("%0d", pool_max), TURNAROUND_TARGET);
  endtask

  task turnaround_engines(int nranks);
    int lengths[3] = '{128, 32, 128};
    tb_comm_cfg cc = env.make_comm(1, nranks);
    env.create_comm(cc);
    for (int i = 0; i < (fp8 ? 4 : 3); i++) begin
      tb_coll coll;
      if (fp8) start_fp8(cc, i, coll);
      else
        env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, lengths[i], 1'b0, 0, 0, 1'b0, 0, coll);
      env.wait_expects(coll.expects, 50000);
      for (int rank = 0; rank < nranks; rank++) measure_turnaround(coll, rank, coll.engines[rank]);
    end
  endtask

  // A fold rank, rank 1 and the last rank, two collectives each. The peer holds its first
  // packets for about the engine's own command and source reads, as a real rank would.
  task turnaround_peer(int nranks);
    int ranks  [3] = '{0, 1, nranks - 1};
    int lengths[2] = '{128, 32};
    env.sb.check_packets = 1'b0;
    foreach (ranks[i]) begin
      tb_comm_cfg cc = new();
      cc.comm = 80 + i;
      cc.nranks = nranks;
      cc.peer_rank = ranks[i];
      cc.engines.push_back(0);
      env.create_comm(cc);
      for (int j = 0; j < (fp8 ? 3 : 2); j++) begin
        tb_coll coll;
        if (fp8) start_fp8(cc, j, coll);
        else
          env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, lengths[j], 1'b0, 0, 0, 1'b0, 0,
                         coll);
        env.peer.early_step.delete();
        if (step_one_partner_ahead(cc, ranks[i])) env.peer.early_step[STEP_DOUBLING_BASE] = 1'b1;
        env.peer.hold_until = tb_cycle + 2 * (cfg.read_latency + cfg.read_jitter) + 100;
        env.peer.setup(coll.model, ranks[i], 0);
        env.wait_expects('{coll.expects[ranks[i]]}, 50000);
        if (env.peer.missing_sends() != 0)
          tb_report::fail($sformatf(
                          "%0d sends of rank %0d never seen", env.peer.missing_sends(), ranks[i]));
        measure_turnaround(coll, ranks[i], 0);
      end
    end
  endtask

  task start_fp8(tb_comm_cfg cc, int variant, output tb_coll coll);
    coll = tb_fp8::prepare(env, cc, fp8_types[variant], OP_SUM, fp8_lengths[variant],
                           fp8_narrow[variant], 0);
    for (int member = 0; member < (cc.peer_rank >= 0 ? 1 : cc.nranks); member++)
      env.post_member(cc, coll, member);
  endtask

  // A rank that takes a fold waits for it, while a step-0 partner without a fold does not.
  static function bit step_one_partner_ahead(tb_comm_cfg cc, int rank);
    int folded = cc.nranks - cc.pow2_floor();
    return rank < 2 * folded && !rank[0] && cc.pow2_floor() > 1 && ((rank / 2) ^ 1) >= folded;
  endfunction

  // Each send after a receive of the same chunk is one sample, counted from the last beat of
  // the latest such receive. The sample is a pool hit when the partner's chunk of the step
  // before came in ahead of our own send of that step.
  function void measure_turnaround(tb_coll coll, int rank, int e);
    tb_port_packet ins[$];
    tb_port_packet outs[$];
    longint unsigned last_in = 0;
    longint unsigned write_back;
    longint unsigned cycles;
    tb_expect ex = coll.expects[rank];
    foreach (monitor[e].rx_packets[i]) begin
      tb_port_packet pkt = monitor[e].rx_packets[i];
      if (!tb_port_monitor::same_coll(pkt.hdr, coll.comm, coll.gen, coll.seq)) continue;
      ins.push_back(pkt);
      if (pkt.last_cycle > last_in) last_in = pkt.last_cycle;
    end
    foreach (monitor[e].tx_packets[i]) begin
      tb_port_packet pkt = monitor[e].tx_packets[i];
      if (tb_port_monitor::same_coll(
              pkt.hdr, coll.comm, coll.gen, coll.seq
          ) && !pkt.hdr.flags[HDR_FLAG_RESEND])
        outs.push_back(pkt);
    end

    foreach (outs[o]) begin
      tb_port_packet previous = null;
      longint unsigned start = 0;
      string path = "direct";
      if (outs[o].hdr.payload_bytes > sample_bytes) continue;
      foreach (ins[i]) begin
        if (ins[i].hdr.chunk != outs[o].hdr.chunk || ins[i].hdr.step >= outs[o].hdr.step ||
            ins[i].last_cycle > outs[o].first_cycle)
          continue;
        if (ins[i].last_cycle > start) start = ins[i].last_cycle;
        if (previous == null || ins[i].hdr.step > previous.hdr.step) previous = ins[i];
      end
      if (previous == null) continue;
      foreach (outs[k]) begin
        if (outs[k].hdr.step == previous.hdr.step && outs[k].hdr.chunk == previous.hdr.chunk &&
            outs[k].first_cycle > previous.last_cycle)
          path = "pool";
      end
      cycles = outs[o].first_cycle - start;
      if (path == "pool") begin
        pool_count++;
        if (cycles > pool_max) pool_max = int'(cycles);
        if (outs[o].first_cycle - previous.last_cycle > pool_partner_max)
          pool_partner_max = int'(outs[o].first_cycle - previous.last_cycle);
      end else begin
        direct_count++;
        if (cycles > direct_max) direct_max = int'(cycles);
      end
      $display(
          "TURNAROUND p=%0d rank %0d step %0d->%0d chunk %0d path %s cycles %0d (%0d from the partner's beat)",
          coll.nranks, rank, previous.hdr.step, outs[o].hdr.step, outs[o].hdr.chunk, path, cycles,
          outs[o].first_cycle - previous.last_cycle);
    end

    // the write-back after the last receive, and the completion write
    write_back = monitor[e].first_write_in(coll.dst[rank], coll.length);
    if (last_in == 0 || write_back == 0 || write_back < last_in) return;
    writeback_count++;
    if (write_back - last_in > writeback_max) writeback_max = int'(write_back - last_in);
    cycles = 0;
    if (env.mem[e].cpl_write_cycle.exists(ex.tag))
      cycles = env.mem[e].cpl_write_cycle[ex.tag] - last_in;
    if (cycles > completion_max) completion_max = int'(cycles);
    $display(
        "TURNAROUND p=%0d rank %0d last receive to write-back cycles %0d, completion write %0d",
        coll.nranks, rank, write_back - last_in, cycles);
  endfunction

  // +length=L bytes, FP32 sum, 16 KiB chunks, W = 16 and the whole pool as quota, as software
  // sets up one large allreduce on an idle engine. The target is set for eight ranks with
  // halving-doubling, and bandwidth_s2 to bandwidth_s5 hold the same run to it on seeds 2
  // to 5. bandwidth_p2 and bandwidth_p4 take two and four ranks, bandwidth_rd runs recursive
  // doubling, bandwidth_w12 keeps W = 12 and a quota of one chunk, bandwidth_fill_tail is the
  // graded run printed for its fill and tail, and those print the figures only.
  task bandwidth(string name);
    int length = plusarg_int("length", 1 << 20);
    int nranks = plusarg_int("ranks", 8);
    bit graded = name == "bandwidth" || has_prefix(name, "bandwidth_s");
    int sum_permille = 0;
    bit doubling = name == "bandwidth_rd";
    bit narrow = name == "bandwidth_w12";
    int worst = 1000;
    longint unsigned last_completion = 0;
    tb_comm_cfg cc;
    tb_coll coll;
    tb_tx_account account[MAX_ENGINES];
    if (env.n < nranks) begin
      tb_report::fail($sformatf("test needs +engines=%0d", nranks));
      return;
    end
    standard_start();
    cc = env.make_comm(1, nranks);
    cc.chunk_code = CHUNK_16K;
    cc.window = plusarg_int("window", narrow ? 12 : 16);
    cc.hd_threshold = doubling ? length : 64 * 1024;
    cc.quota = plusarg_int("quota", narrow ? 16 : POOL_BLOCKS);
    env.create_comm(cc);
    $display(
        "BANDWIDTH configuration: %0d ranks, %0d KiB chunks, W = %0d, quota %0d blocks, threshold %0d bytes, read latency %0d cycles, jitter %0d",
        nranks, 1 << cc.chunk_code, cc.window, cc.quota, cc.hd_threshold, cfg.read_latency,
        cfg.read_jitter);
    for (int e = 0; e < env.n; e++) monitor[e].clear();
    for (int e = 0; e < env.n; e++) begin
      automatic int engine = e;
      account[e] = new(e, env.transport.tx_vif[e], env.probe[e]);
      fork
        account[engine].run();
      join_none
    end
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
    for (int rank = 0; rank < nranks; rank++)
      account[coll.engines[rank]].watch_destination(monitor[coll.engines[rank]], coll.dst[rank],
                                                    1024 << cc.chunk_code, length);
    for (int rank = 0; rank < nranks; rank++) env.post_member(cc, coll, rank);
    if ((erm_dpi_coll_info(coll.model, INFO_HD) == 0) != doubling)
      tb_report::fail(
          doubling ? "the collective runs halving-doubling" :
                                 "the collective does not run halving-doubling");
    env.wait_expects(coll.expects, cfg.timeout_cycles);

    for (int rank = 0; rank < nranks; rank++) begin
      tb_port_monitor m = monitor[coll.engines[rank]];
      longint unsigned span = m.tx_last_payload - m.tx_first_payload + 1;
      int permille = int'((longint'(m.tx_payload_beats) * 1000) / span);
      if (m.tx_payload_beats == 0) permille = 0;
      if (permille < worst) worst = permille;
      sum_permille += permille;
      $display(
          "BANDWIDTH rank %0d payload on %0d of %0d cycles (%0d.%0d%%), %0d resent and %0d header or control beats",
          rank, m.tx_payload_beats, span, permille / 10, permille % 10, m.tx_resend_beats,
          m.tx_other_beats);
      $display(
          "BANDWIDTH rank %0d host reads %0d beats, writes %0d beats, most reads outstanding %0d (information)",
          rank, m.read_beats, m.write_beats, env.mem[coll.engines[rank]].max_reads_outstanding);
      if (!account[coll.engines[rank]].report("BANDWIDTH", rank))
        tb_report::fail($sformatf("rank %0d TX cycle classes do not add up to the span", rank));
      if (account[coll.engines[rank]].span() != span)
        tb_report::fail($sformatf(
                        "rank %0d accounting span %0d, monitor span %0d",
                        rank,
                        account[coll.engines[rank]].span(),
                        span
                        ));
    end
    // doorbell to the completion entry in host memory, so a later first beat cannot hide
    foreach (coll.expects[i]) begin
      tb_expect ex = coll.expects[i];
      longint unsigned written = ex.done_cycle;
      if (env.mem[ex.engine].cpl_write_cycle.exists(ex.tag))
        written = env.mem[ex.engine].cpl_write_cycle[ex.tag];
      if (written - ex.post_cycle > last_completion) last_completion = written - ex.post_cycle;
      $display("BANDWIDTH rank %0d doorbell to completion %0d cycles", ex.rank,
               written - ex.post_cycle);
    end
    $display("BANDWIDTH doorbell to the last completion %0d cycles", last_completion);
    $display(
        "BANDWIDTH seed %0d: lowest rank %0d.%0d%%, mean over the ranks %0d.%0d%%, doorbell to the last completion %0d cycles",
        cfg.seed, worst / 10, worst % 10, sum_permille / nranks / 10, sum_permille / nranks % 10,
        last_completion);
    $display(
        "BANDWIDTH %0d bytes, %0d ranks, %s, lowest rank %0d.%0d%% of cycles carry payload, target %0d%%%s",
        length, nranks, doubling ? "recursive doubling" : "halving-doubling", worst / 10,
        worst % 10, PAYLOAD_TARGET_PERCENT, graded ? "" : " (information)");
    if (graded && worst < int'(PAYLOAD_TARGET_PERCENT) * 10)
      tb_report::miss("bandwidth_payload", $sformatf("%0d.%0d", worst / 10, worst % 10),
                      PAYLOAD_TARGET_PERCENT);
  endtask

  // +commits=N communicator commits and +destroys=M communicator destroys, each on both
  // engines, hit busy communicators while +streams=S contexts stream on other communicators.
  task reconfig();
    int commits = plusarg_int("commits", 200);
    int destroys = plusarg_int("destroys", 20);
    int streams = plusarg_int("streams", 32);
    tb_comm_cfg stream_comms[$];
    tb_coll stream_live[$];
    tb_perf_busy busy[$];
    tb_perf_commit commit_log[$];
    tb_perf_abort abort_log[$];
    tb_comm_cfg full;
    int commits_done = 0;
    int destroys_started = 0;
    int destroys_done = 0;
    int next = 0;
    longint unsigned baseline_first;
    longint unsigned baseline_last;
    if (env.n < 2) begin
      tb_report::fail("test needs +engines=2");
      return;
    end
    env.reset();
    env.bring_up(1, 8, 8);

    // four streaming communicators, eight busy ones and one for a full-window collective
    for (int i = 0; i < 4; i++) begin
      tb_comm_cfg cc = env.make_comm(100 + i, 2);
      cc.window = 4;
      env.create_comm(cc);
      stream_comms.push_back(cc);
    end
    for (int i = 0; i < 8; i++) begin
      tb_perf_busy b = new();
      b.cc = env.make_comm(200 + i, 2);
      b.cc.window = 4;
      env.create_comm(b.cc);
      busy.push_back(b);
    end
    full = env.make_comm(300, 2);
    full.chunk_code = CHUNK_16K;
    full.window = 16;
    env.create_comm(full);

    // streaming load, then a stretch without commits as the baseline
    repeat (200) begin
      refill(stream_comms, stream_live, streams);
      repeat (16) @(posedge env.ctl.clk);
    end
    baseline_first = tb_cycle;
    repeat (200) begin
      refill(stream_comms, stream_live, streams);
      repeat (16) @(posedge env.ctl.clk);
    end
    baseline_last = tb_cycle;

    while (commits_done < commits || destroys_started < destroys - 1 || destroys_done < destroys_started)
    begin
      tb_perf_busy b = null;
      refill(stream_comms, stream_live, streams);
      settle(commit_log, abort_log);
      foreach (busy[i]) begin
        if (busy[i].destroy_event >= 0 && destroy_ready(busy[i])) begin
          destroy_finish(busy[i], abort_log, 1'b1);
          destroys_done++;
        end
      end
      for (int i = 0; i < busy.size() && b == null; i++) begin
        tb_perf_busy candidate = busy[(next+i)%busy.size()];
        prune(candidate.live);
        if (candidate.destroy_event < 0 && all_done(
                candidate.commits
            ) && candidate.live.size() <= 2) begin
          b = candidate;
          next = (next + i + 1) % busy.size();
        end
      end
      if (b == null || commits_done >= commits && destroys_started >= destroys - 1) begin
        repeat (16) @(posedge env.ctl.clk);
        continue;
      end
      if (destroys_started < destroys - 1 && (commits_done >= commits ||
                                               commits_done * destroys >= (destroys_started + 1) * commits)) begin
        destroy_start(b, destroys_started, 1'b1);
        destroys_started++;
      end else begin
        commit_busy(b, commit_log);
        commits_done++;
      end
    end

    // the last destroy with nothing else live, then a collective that needs every page
    env.wait_all(400000);
    settle(commit_log, abort_log);
    if (destroys > 0) begin
      destroy_start(busy[next], destroys_done, 1'b0);
      while (!destroy_ready(busy[next])) @(posedge env.ctl.clk);
      destroy_finish(busy[next], abort_log, 1'b0);
      destroys_done++;
      full_window_after_destroy(full, abort_log);
      env.wait_all(50000);
      settle(commit_log, abort_log);
    end
    for (int e = 0; e < 2; e++) env.check_idle(e);
    reconfig_report(commit_log, abort_log, commits_done, destroys_done, baseline_first,
                    baseline_last);
  endtask

  static function bit all_done(tb_expect list[$]);
    foreach (list[i]) if (list[i] != null && !list[i].done) return 1'b0;
    return 1'b1;
  endfunction

  // drop the collectives that every member has completed
  static function void prune(ref tb_coll list[$]);
    for (int i = list.size() - 1; i >= 0; i--) if (all_done(list[i].expects)) list.delete(i);
  endfunction

  task refill(tb_comm_cfg comms[$], ref tb_coll live[$], input int streams);
    prune(live);
    while (live.size() < streams) begin
      tb_coll coll;
      env.start_coll(comms[live.size()%comms.size()], OPC_ALLREDUCE, DT_FP32, OP_SUM, 32 * 1024,
                     1'b0, 0, 0, 1'b0, 0, coll);
      live.push_back(coll);
    end
  endtask

  // A collective keeps the communicator busy, then the shadow and the commit on each member.
  task commit_busy(tb_perf_busy b, ref tb_perf_commit commit_log[$]);
    tb_coll coll;
    env.start_coll(b.cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 2048, 1'b0, 0, 0, 1'b0, 0, coll);
    b.live.push_back(coll);
    b.cc.gen = (b.cc.gen + 1) % 256;
    b.commits.delete();
    shadow_all(b.cc);
    foreach (b.cc.engines[rank]) begin
      int e = b.cc.engines[rank];
      tb_perf_commit record = new();
      record.engine = e;
      record.rank = rank;
      record.slot = monitor[e].watch(
          env.sw[e].ring_base[0] + longint'(env.sw[e].ring_tail[0]) * CMD_BYTES, CMD_BYTES);
      record.earlier = b.live;
      env.sw[e].commit(0, b.cc.comm, 0, b.cc.gen, record.ex);
      b.commits.push_back(record.ex);
      commit_log.push_back(record);
    end
  endtask

  // Both members take their shadow at once. The outer fork keeps the wait to these writes.
  task shadow_all(tb_comm_cfg cc);
    fork
      begin
        foreach (cc.engines[rank]) begin
          automatic int member = rank;
          fork
            begin
              bit refused;
              env.sw[cc.engines[member]].shadow(cc, member, refused);
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  // Under load both members hold a collective of the communicator when it is destroyed, first
  // on engine 0 and then on engine 1. The last destroy holds one on engine 0 alone, which
  // waits for its partner and so is surely live.
  task destroy_start(tb_perf_busy b, int event_index, bit both);
    tb_coll coll = env.prepare_coll(b.cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, both ? 16384 : 4096);
    b.loaded.delete();
    for (int rank = 0; rank < (both ? 2 : 1); rank++) begin
      b.loaded.push_back(monitor[b.cc.engines[rank]].watch(coll.src[rank], coll.length));
      env.post_member(b.cc, coll, rank);
    end
    b.live.push_back(coll);
    b.destroy_event = event_index;
    b.destroy_start = tb_cycle;
  endtask

  function bit destroy_ready(tb_perf_busy b);
    if (tb_cycle - b.destroy_start > 20000) begin
      tb_report::fail($sformatf("comm %0d: collective not started before its destroy", b.cc.comm));
      return 1'b1;
    end
    foreach (b.loaded[i]) if (b.loaded[i].bursts == 0) return 1'b0;
    return 1'b1;
  endfunction

  task destroy_finish(tb_perf_busy b, ref tb_perf_abort abort_log[$], input bit both);
    foreach (b.loaded[rank]) monitor[b.cc.engines[rank]].unwatch(b.loaded[rank]);

    // Every collective of the communicator not done yet may now end in an abort. One not yet
    // taken at the destroy gets INVALID_COMM.
    foreach (b.live[i]) begin
      foreach (b.live[i].expects[rank]) begin
        tb_expect ex = b.live[i].expects[rank];
        if (ex == null || ex.done) continue;
        if (both) ex.allowed.push_back(ST_INVALID_COMM);
        ex.allowed.push_back(ST_ABORT_DESTROY);
        if (rank == 1) ex.allowed.push_back(ST_PEER_ABORT);
        if (!both) ex.allowed = '{ST_ABORT_DESTROY};
      end
    end
    foreach (b.cc.engines[rank]) begin
      destroy_engine(b, rank, b.destroy_event, abort_log, !both && rank == 0);
      if (rank == 0) repeat (100) @(posedge env.ctl.clk);
    end
    b.destroy_event = -1;

    // create it again on a new generation
    b.cc.gen = (b.cc.gen + 40) % 256;
    b.commits.delete();
    shadow_all(b.cc);
    foreach (b.cc.engines[rank]) begin
      tb_expect ex;
      env.sw[b.cc.engines[rank]].commit(0, b.cc.comm, 0, b.cc.gen, ex);
      b.commits.push_back(ex);
    end
  endtask

  task destroy_engine(tb_perf_busy b, int rank, int event_index, ref tb_perf_abort abort_log[$],
                      input bit timed_free = 1'b0);
    int e = b.cc.engines[rank];
    bit [31:0] status;
    tb_perf_abort records[$];
    foreach (b.live[i]) begin
      tb_perf_abort record;
      tb_expect ex = b.live[i].expects.size() > rank ? b.live[i].expects[rank] : null;
      if (ex == null || ex.done) continue;
      record = new();
      record.event_index = event_index;
      record.engine = e;
      record.ex = ex;
      record.src = monitor[e].watch(b.live[i].src[rank], b.live[i].length);
      record.dst = monitor[e].watch(b.live[i].dst[rank], b.live[i].length);
      records.push_back(record);
    end
    env.sw[e].reg_write(REG_COMM_ID, 32'(b.cc.comm));
    env.sw[e].reg_write(REG_COMM_CMD, 32'(COMM_CMD_DESTROY));
    env.sw[e].wait_comm_idle(status);
    foreach (records[i]) begin
      records[i].destroyed = env.axil[e].accepted_at;
      records[i].effective = tb_cycle;
      abort_log.push_back(records[i]);
    end
    erm_dpi_destroy(env.sw[e].model, b.cc.comm);
    if (timed_free) begin
      free_destroyed = env.axil[e].accepted_at;
      free_cycle = 0;
      fork
        poll_free(e);
      join_none
    end
  endtask

  // FREE_COUNT read back to back until it shows every page and pool block
  task poll_free(int e);
    bit [31:0] value;
    while (free_cycle == 0 && tb_cycle - free_destroyed < 20000) begin
      env.sw[e].reg_read(REG_FREE_COUNT, value);
      if (int'(value[8:0]) == N_PAGES && int'(value[22:16]) == 64) free_cycle = tb_cycle;
    end
  endtask

  // Keep what the watches saw once their commit or context is done, and drop the watches.
  function void settle(tb_perf_commit commit_log[$], tb_perf_abort abort_log[$]);
    foreach (commit_log[i]) begin
      tb_perf_commit record = commit_log[i];
      if (record.settled || !record.ex.done) continue;
      record.fetched = record.slot.first_response;
      monitor[record.engine].unwatch(record.slot);
      record.settled = 1'b1;
    end
    foreach (abort_log[i]) begin
      tb_perf_abort record = abort_log[i];
      if (record.settled || !record.ex.done) continue;
      record.last_response = record.src.last_response > record.dst.last_response ?
          record.src.last_response : record.dst.last_response;
      record.last_request = record.src.last_request > record.dst.last_request ?
          record.src.last_request : record.dst.last_request;
      monitor[record.engine].unwatch(record.src);
      monitor[record.engine].unwatch(record.dst);
      record.settled = 1'b1;
    end
  endfunction

  // Admission of a collective that reserves all 256 pages shows that the destroy gave back
  // every page of its contexts.
  task full_window_after_destroy(tb_comm_cfg full, tb_perf_abort abort_log[$]);
    tb_coll coll;
    tb_port_watch loaded;
    longint unsigned destroyed = 0;
    longint unsigned posted;
    foreach (abort_log[i])
      if (abort_log[i].destroyed > destroyed) destroyed = abort_log[i].destroyed;

    // STATUS shows every context gone
    for (int rank = 0; rank < 2; rank++) begin
      bit [31:0] status;
      int e = full.engines[rank];
      do begin
        env.sw[e].reg_read(REG_STATUS, status);
        if (tb_cycle - destroyed > 20000) break;
      end while (!status[1] || status[14:8] != 0);
      $display("RECONFIG engine %0d STATUS idle %0d cycles after the last destroy (information)",
               e, tb_cycle - destroyed);
    end
    coll = env.prepare_coll(full, OPC_ALLREDUCE, DT_FP32, OP_SUM, 256 * 1024);
    if (erm_dpi_coll_info(coll.model, INFO_PAGES) != N_PAGES)
      tb_report::fail(
          $sformatf(
          "full-window collective reserves %0d pages", erm_dpi_coll_info(coll.model, INFO_PAGES)));
    loaded = monitor[full.engines[0]].watch(coll.src[0], coll.length);
    posted = tb_cycle;
    for (int rank = 0; rank < 2; rank++) env.post_member(full, coll, rank);
    env.wait_expects(coll.expects, 400000);
    $display(
        "RECONFIG full-window collective posted %0d cycles after the last destroy, first source read %0d cycles after its post",
        posted - destroyed, loaded.first_response - posted);
    monitor[full.engines[0]].unwatch(loaded);
  endtask

  function void reconfig_report(tb_perf_commit commit_log[$], tb_perf_abort abort_log[$],
                                int commits_done, int destroys_done,
                                longint unsigned baseline_first, longint unsigned baseline_last);
    int unsigned rx_stall_max = 0;
    int unsigned tx_gap_max = 0;
    int unsigned idle_commits = 0;
    int unsigned baseline_rx = 0;
    int unsigned baseline_tx = 0;
    int unsigned destroy_max = 0;
    int unsigned late_bursts = 0;
    longint unsigned free_from = free_destroyed;
    longint unsigned free_took;
    int unsigned destroy_aborts = 0;
    int unsigned peer_aborts = 0;
    int unsigned invalid = 0;
    bit hit[int];

    // commits: busy communicator, RX stalls and TX gaps between the slot fetch and the entry
    foreach (commit_log[i]) begin
      tb_perf_commit record = commit_log[i];
      int e = record.engine;
      bit busy_then = 1'b0;
      longint unsigned first = record.fetched != 0 ? record.fetched : record.ex.post_cycle;
      longint unsigned last;
      int unsigned rx_stall;
      int unsigned tx_gap;
      if (!record.ex.done || !env.mem[e].cpl_write_cycle.exists(record.ex.tag)) continue;
      last = env.mem[e].cpl_write_cycle[record.ex.tag];
      foreach (record.earlier[c]) begin
        tb_expect ex = record.earlier[c].expects[record.rank];
        if (ex != null && ex.done && ex.done_cycle > record.ex.done_cycle) busy_then = 1'b1;
      end
      if (!busy_then) idle_commits++;
      rx_stall = monitor[e].longest_run(1'b0, first, last);
      tx_gap   = monitor[e].longest_run(1'b1, first, last, 1'b1);
      if (rx_stall > rx_stall_max) rx_stall_max = rx_stall;
      if (tx_gap > tx_gap_max) tx_gap_max = tx_gap;
    end
    for (int e = 0; e < 2; e++) begin
      int unsigned value = monitor[e].longest_run(1'b0, baseline_first, baseline_last);
      if (value > baseline_rx) baseline_rx = value;
      value = monitor[e].longest_run(1'b1, baseline_first, baseline_last);
      if (value > baseline_tx) baseline_tx = value;
    end

    // destroys: the abort completion against the destroy and the last AXI response
    foreach (abort_log[i]) begin
      tb_perf_abort record = abort_log[i];
      int e = record.engine;
      longint unsigned start;
      longint unsigned written;
      if (!record.ex.done) continue;
      if (record.ex.seen.status == ST_PEER_ABORT) peer_aborts++;
      if (record.ex.seen.status == ST_INVALID_COMM) invalid++;
      if (record.ex.seen.status != ST_ABORT_DESTROY) continue;
      destroy_aborts++;
      if (record.last_request > record.effective) late_bursts++;
      if (e == 0 && record.destroyed == free_destroyed && record.last_response > free_from)
        free_from = record.last_response;
      hit[record.event_index] = 1'b1;
      if (!env.mem[e].cpl_write_cycle.exists(record.ex.tag)) continue;
      written = env.mem[e].cpl_write_cycle[record.ex.tag];
      start   = record.last_response > record.destroyed ? record.last_response : record.destroyed;
      if (written > start && written - start > destroy_max) destroy_max = int'(written - start);
      if (written > start && written - start > DESTROY_TARGET)
        $display(
            "RECONFIG destroy %0d engine %0d comm %0d seq %0d: DESTROY at %0d, last AXI response %0d, abort entry at %0d, %0d cycles",
            record.event_index,
            e,
            record.ex.coll != null ? record.ex.coll.comm : -1,
            record.ex.coll != null ? record.ex.coll.seq : -1,
            record.destroyed,
            record.last_response,
            written,
            written - start
        );
    end

    $display(
        "RECONFIG %0d commits and %0d destroys, each on both engines, %0d commits found their communicator idle",
        commits_done, destroys_done, idle_commits);
    $display(
        "RECONFIG commit windows: longest RX stall %0d cycles, target %0d; longest TX gap starting in one %0d cycles (information)",
        rx_stall_max, COMMIT_STALL_TARGET, tx_gap_max);
    $display(
        "RECONFIG baseline without commits: longest RX stall %0d cycles, longest TX gap %0d cycles (information)",
        baseline_rx, baseline_tx);
    $display(
        "RECONFIG destroys: %0d ABORT_DESTROY, %0d PEER_ABORT and %0d INVALID_COMM completions, abort entry at most %0d cycles after the destroy and its last AXI response, target %0d",
        destroy_aborts, peer_aborts, invalid, destroy_max, DESTROY_TARGET);
    free_took = free_cycle > free_from ? free_cycle - free_from : 0;
    $display(
        "RECONFIG last destroy: FREE_COUNT full %0d cycles after the destroy and its last AXI response, target %0d",
        free_took, DESTROY_TARGET);
    if (free_destroyed != 0 && (free_cycle == 0 || free_took > DESTROY_TARGET))
      tb_report::fail($sformatf("FREE_COUNT full %0d cycles after the last destroy, target %0d",
                                free_took, DESTROY_TARGET));
    if (late_bursts != 0)
      tb_report::fail($sformatf("%0d destroyed contexts issued an AXI burst after their destroy",
                                late_bursts));
    if (idle_commits != 0)
      tb_report::fail($sformatf("%0d commits found their communicator idle", idle_commits));
    if (hit.size() < destroys_done)
      tb_report::fail(
          $sformatf(
          "%0d of %0d destroys aborted no context", destroys_done - hit.size(), destroys_done));
    if (rx_stall_max > COMMIT_STALL_TARGET)
      tb_report::fail(
          $sformatf(
          "RX stalled %0d cycles in a commit window, target %0d", rx_stall_max, COMMIT_STALL_TARGET
          ));
    if (destroy_max > DESTROY_TARGET)
      tb_report::fail($sformatf(
                      "abort entry %0d cycles after the destroy and its last AXI response, target %0d",
                      destroy_max,
                      DESTROY_TARGET
                      ));
  endfunction
endclass
