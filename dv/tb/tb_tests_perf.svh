// Performance tests: per-step turnaround, bandwidth and reconfiguration under load
class tb_tests_perf;
  tb_env env;
  tb_cfg cfg;
  tb_port_monitor monitor[MAX_ENGINES];

  localparam int unsigned TURNAROUND_TARGET = 32;
  localparam int unsigned PAYLOAD_TARGET_PERCENT = 90;

  // turnaround samples
  int unsigned direct_max;
  int unsigned direct_count;
  int unsigned pool_max;
  int unsigned pool_count;
  int unsigned pool_partner_max;
  int unsigned writeback_max;
  int unsigned writeback_count;
  int unsigned completion_max;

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
    if (has_prefix(name, "turnaround")) turnaround();
    else if (has_prefix(name, "bandwidth")) bandwidth();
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
        tb_report::fail(
            $sformatf(
            "write-back turnaround %0d cycles, target %0d", writeback_max, TURNAROUND_TARGET));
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
    if (direct_max > TURNAROUND_TARGET || pool_max > TURNAROUND_TARGET)
      tb_report::fail(
          $sformatf(
          "turnaround direct %0d pool %0d, target %0d", direct_max, pool_max, TURNAROUND_TARGET));
  endtask

  task turnaround_engines(int nranks);
    int lengths[3] = '{128, 32, 128};
    tb_comm_cfg cc = env.make_comm(1, nranks);
    env.create_comm(cc);
    foreach (lengths[i]) begin
      tb_coll coll;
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
      foreach (lengths[j]) begin
        tb_coll coll;
        env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, lengths[j], 1'b0, 0, 0, 1'b0, 0, coll);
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
      if (outs[o].hdr.payload_bytes > LINE_BYTES) continue;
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

  // +length=L bytes, FP32 sum among eight engines, halving-doubling on 16 KiB chunks
  task bandwidth();
    int length = plusarg_int("length", 1 << 20);
    int worst = 1000;
    tb_comm_cfg cc;
    tb_coll coll;
    if (env.n < 8) begin
      tb_report::fail("test needs +engines=8");
      return;
    end
    standard_start();
    cc = env.make_comm(1, 8);
    cc.chunk_code = CHUNK_16K;
    cc.window = 12;
    cc.hd_threshold = 64 * 1024;
    env.create_comm(cc);
    for (int e = 0; e < env.n; e++) monitor[e].clear();
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length, 1'b0, 0, 0, 1'b0, 0, coll);
    if (erm_dpi_coll_info(coll.model, INFO_HD) == 0)
      tb_report::fail("the collective does not run halving-doubling");
    env.wait_expects(coll.expects, cfg.timeout_cycles);

    for (int rank = 0; rank < 8; rank++) begin
      tb_port_monitor m = monitor[coll.engines[rank]];
      longint unsigned span = m.tx_last_payload - m.tx_first_payload + 1;
      int permille = int'((longint'(m.tx_payload_beats) * 1000) / span);
      if (m.tx_payload_beats == 0) permille = 0;
      if (permille < worst) worst = permille;
      $display("BANDWIDTH rank %0d payload on %0d of %0d cycles (%0d.%0d%%), %0d other beats",
               rank, m.tx_payload_beats, span, permille / 10, permille % 10, m.tx_other_beats);
    end
    $display("BANDWIDTH %0d bytes, lowest rank %0d.%0d%% of cycles carry payload, target %0d%%",
             length, worst / 10, worst % 10, PAYLOAD_TARGET_PERCENT);
    if (worst < int'(PAYLOAD_TARGET_PERCENT) * 10)
      tb_report::fail($sformatf(
                      "TX payload on %0d.%0d%% of cycles, target %0d%%",
                      worst / 10,
                      worst % 10,
                      PAYLOAD_TARGET_PERCENT
                      ));
  endtask
endclass
