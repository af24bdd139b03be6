// Destroys that leave work of the aborted contexts behind in the engine's queues

class tb_tests_dead_work;
  tb_env env;
  tb_cfg cfg;
  tb_tests_destroy base;
  tb_tests_errors errors;

  localparam int PAGES = 256;
  localparam int BLOCKS = 64;

  // streaming collectives, kept in the object for the forked refill
  tb_coll stream_live[$];
  tb_coll stream_done[$];
  bit stream_stop;
  bit stream_running;

  // contexts that only hold slots and pages until their communicator goes
  tb_raw_coll fillers[$];

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    base = new(env);
    errors = base.errors;
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "destroy_load_behind_bank0",
        "destroy_dead_hostwr_tag_wrap",
        "destroy_dead_wb_plan_tag_wrap",
        "destroy_mid_host_write",
        "destroy_cq_write_latency",
        "destroy_idle_dead_payload",
        "destroy_mid_load_slverr"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_dead_work tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "destroy_load_behind_bank0": load_behind_bank0();
      "destroy_dead_hostwr_tag_wrap": tag_wrap(1'b1);
      "destroy_dead_wb_plan_tag_wrap": tag_wrap(1'b0);
      "destroy_mid_host_write": mid_host_write();
      "destroy_cq_write_latency": cq_write_latency();
      "destroy_idle_dead_payload": idle_dead_payload();
      "destroy_mid_load_slverr": mid_load_slverr();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  // common steps

  task idle(int unsigned cycles);
    repeat (cycles) @(posedge env.ctl.clk);
  endtask

  // Collectives of the given communicators, started by turns until count are live
  task run_streams(tb_comm_cfg comms[$], int count, int length);
    int next = 0;
    stream_stop = 1'b0;
    stream_running = 1'b1;
    fork
      begin
        while (!stream_stop) begin
          for (int i = stream_live.size() - 1; i >= 0; i--) begin
            if (tb_tests_perf::all_done(stream_live[i].expects)) begin
              stream_done.push_back(stream_live[i]);
              stream_live.delete(i);
            end
          end
          while (!stream_stop && stream_live.size() < count) begin
            tb_coll coll;
            env.start_coll(comms[next%comms.size()], OPC_ALLREDUCE, DT_FP32, OP_SUM, length, 1'b0,
                           0, 0, 1'b0, 0, coll);
            stream_live.push_back(coll);
            next++;
          end
          repeat (16) @(posedge env.ctl.clk);
        end
        stream_running = 1'b0;
      end
    join_none
  endtask

  // no new stream, and every one started has its completions
  task stop_streams(int unsigned limit);
    tb_expect list[$];
    stream_stop = 1'b1;
    while (stream_running) @(posedge env.ctl.clk);
    foreach (stream_live[i]) begin
      foreach (stream_live[i].expects[r]) list.push_back(stream_live[i].expects[r]);
    end
    env.wait_expects(list, limit);
    $display("DEAD_WORK: %0d streaming collectives completed",
             stream_done.size() + stream_live.size());
  endtask

  // A refused shadow makes every later command of the communicator INVALID_COMM in the
  // model too, so the test would pass without running anything.
  task check_created(tb_comm_cfg cc);
    foreach (cc.engines[rank]) begin
      bit [31:0] status;
      env.sw[cc.engines[rank]].reg_read(REG_COMM_STATUS, status);
      if ((status & COMM_STATUS_ERROR) != 0)
        tb_report::fail(
            $sformatf(
            "testbench: engine %0d refused the shadow of comm %0d", cc.engines[rank], cc.comm));
      if (cc.peer_rank >= 0) break;
    end
  endtask

  // a two-rank communicator of engines 0 and 1
  task pair_comm(int comm, int chunk_code, int window, int hd_threshold, output tb_comm_cfg cc);
    cc = env.make_comm(comm, 2);
    cc.chunk_code = chunk_code;
    cc.window = window;
    cc.hd_threshold = hd_threshold;
    env.create_comm(cc);
    check_created(cc);
  endtask

  // stream communicators numbered from 100 on
  task stream_comms(int count, int chunk_code, int window, int hd_threshold,
                    ref tb_comm_cfg comms[$]);
    for (int i = 0; i < count; i++) begin
      tb_comm_cfg other;
      pair_comm(100 + i, chunk_code, window, hd_threshold, other);
      comms.push_back(other);
    end
  endtask

  task peer_victim_comm(int comm, int nranks, int rank, int chunk_code, int window,
                        output tb_comm_cfg cc, input int hd_threshold = 32'h7FFF_FFFF,
                        input int ring = 0);
    base.victim_comm(comm, nranks, rank, chunk_code, window, cc, hd_threshold, ring);
    check_created(cc);
  endtask

  // Collectives that only hold their context, each of the given length, posted with one doorbell
  task post_fillers(tb_comm_cfg cc, int count, int length);
    erm_cmd_t   cmds [$];
    tb_expect   list [$];
    tb_raw_coll batch[$];
    for (int i = 0; i < count; i++) begin
      tb_raw_coll raw = errors.prepare_raw(cc, length);
      batch.push_back(raw);
      cmds.push_back(raw.cmd);
    end
    errors.post_batch(0, cc.ring, cmds, list);
    foreach (batch[i]) begin
      batch[i].ex = list[i];
      batch[i].ex.allowed = '{ST_ABORT_DESTROY};
      errors.monitor[0].unwatch(batch[i].src_watch);
      errors.monitor[0].unwatch(batch[i].dst_watch);
      fillers.push_back(batch[i]);
    end
  endtask

  // Fillers that reserve close to the given number of pages, the largest first
  task post_filler_pages(tb_comm_cfg cc, int pages);
    int remaining = pages;
    while (remaining > 0) begin
      int best_length = 0;
      int best_pages = 0;
      for (int kib = 1; kib <= 64; kib++) begin
        int need = tb_tests_destroy::reserved_pages(cc, kib * 1024);
        if (need <= remaining && need > best_pages) begin
          best_pages  = need;
          best_length = kib * 1024;
        end
      end
      if (best_pages == 0) break;
      post_fillers(cc, 1, best_length);
      remaining -= best_pages;
    end
  endtask

  // A victim whose source and destination start on a 4 KiB boundary, so its host-write
  // bursts are whole pages of 32 lines
  task post_aligned_victim(tb_comm_cfg cc, int length, output tb_raw_coll raw);
    erm_cmd_t cmds[$];
    tb_expect list[$];
    raw = new();
    raw.engine = 0;
    raw.comm = cc.comm;
    raw.length = length;
    raw.src = env.sw[0].alloc(length + 4096, 4096);
    raw.dst = env.sw[0].alloc(length + 4096, 4096);
    for (int offset = 0; offset < length; offset += LINE_BYTES) begin
      line_t line;
      for (int word = 0; word < LINE_BYTES / 4; word++) line[32*word+:32] = $urandom;
      env.mem[0].write_span(raw.src + longint'(offset), line, LINE_BYTES);
    end
    raw.cmd = errors.raw_cmd(0, cc.comm, cc.cq, length, raw.src, raw.dst);
    raw.src_watch = errors.monitor[0].watch(raw.src, length);
    raw.dst_watch = errors.monitor[0].watch(raw.dst, length);
    cmds.push_back(raw.cmd);
    errors.post_batch(0, cc.ring, cmds, list);
    raw.ex = list[0];
    raw.ex.allowed = '{ST_ABORT_DESTROY};
    base.victims.push_back(raw);
  endtask

  // the partner's data packet of a victim at one step and chunk
  function tb_packet partner_packet(tb_raw_coll raw, int step, int chunk, int bytes);
    return
        errors.data_packet(PEER_BASE + 1, raw.comm, raw.ex.gen, raw.ex.seq, step, chunk, bytes, 1);
  endfunction

  // the first AW of engine 0 into a range, at or after a cycle, 0 when none
  function longint unsigned first_aw(longint unsigned addr, int unsigned bytes,
                                     longint unsigned after);
    foreach (env.mem[0].write_log[i]) begin
      tb_axi_burst burst = env.mem[0].write_log[i];
      if (burst.accept_cycle < after) continue;
      if (env.mem[0].burst_touches(burst, addr, bytes)) return burst.accept_cycle;
    end
    return 0;
  endfunction

  task wait_aw(longint unsigned addr, int unsigned bytes, longint unsigned after,
               int unsigned limit, output longint unsigned cycle);
    longint unsigned start_cycle = tb_cycle;
    cycle = first_aw(addr, bytes, after);
    while (cycle == 0 && tb_cycle - start_cycle < limit) begin
      @(posedge env.ctl.clk);
      cycle = first_aw(addr, bytes, after);
    end
  endtask

  // read bursts of engine 0 into a range still waiting for their data
  function int reads_pending(longint unsigned addr, int unsigned bytes);
    int total = 0;
    foreach (env.mem[0].read_q[id]) begin
      for (int k = 0; k < env.mem[0].read_q[id].size(); k++) begin
        if (env.mem[0].burst_touches(env.mem[0].read_q[id][k], addr, bytes)) total++;
      end
    end
    return total;
  endfunction

  // The destination of an aborted collective belongs to software again once its completion
  // entry is written, so no byte of it may be written from then on.
  task check_no_late_write(tb_raw_coll raw);
    longint unsigned entry;
    longint unsigned late;
    if (!env.mem[0].cpl_write_cycle.exists(raw.ex.tag)) begin
      tb_report::fail($sformatf(
                      "comm %0d seq %0d: no completion entry to check against", raw.comm, raw.ex.seq
                      ));
      return;
    end
    entry = env.mem[0].cpl_write_cycle[raw.ex.tag];
    late  = env.mem[0].write_into(raw.dst, raw.length, entry);
    if (late != 0)
      tb_report::fail($sformatf(
                      "comm %0d seq %0d: destination written at cycle %0d, %0d cycles after its completion entry",
                      raw.comm,
                      raw.ex.seq,
                      late,
                      late - entry
                      ));
  endtask

  // DESTROY of a communicator whose ID is already in COMM_ID, timed as the destroy tests do
  task destroy_written(int comm);
    bit [31:0] status;
    base.written = tb_cycle;
    env.sw[0].reg_write(REG_COMM_CMD, 32'(COMM_CMD_DESTROY));
    env.sw[0].wait_comm_idle(status);
    base.effective = tb_cycle;
    erm_dpi_destroy(env.sw[0].model, comm);
    base.free_at = 0;
  endtask

  task read_status(output bit [31:0] value);
    env.sw[0].reg_read(REG_STATUS, value);
  endtask

  // destroy_load_behind_bank0

  // Four communicators of engines 0 and 1 stream 128-byte allreduces, so every chunk starts
  // in bank 0, while fillers keep scratch so full that the streams wait for pages. Each round
  // two victims of 128 bytes load behind them and are destroyed as their source data comes
  // back. Their pages go to a waiting stream at once, and that stream's result must still
  // match the model. The list runs it with short reads, so the new owner's own load lands
  // early and a dead line written after it would show in the result.
  task load_behind_bank0();
    tb_comm_cfg streams[$];
    tb_comm_cfg filler_cc;
    int rounds = errors.plusarg_int("rounds", 16);
    int stream_pages;
    int victim_pages;
    int fit = 36;
    base.start(2);
    stream_comms(4, 0, 2, 32'h7FFF_FFFF, streams);
    peer_victim_comm(61, 2, 0, 0, 16, filler_cc, 32'h7FFF_FFFF, 1);
    stream_pages = tb_tests_destroy::reserved_pages(streams[0], 128);
    victim_pages = tb_tests_destroy::reserved_pages(streams[0], 128);
    post_filler_pages(filler_cc, PAGES - 2 * victim_pages - fit * stream_pages);
    errors.wait_live(0, fillers.size(), 40000);
    $display("DESTROY load_behind_bank0: %0d fillers, %0d pages per stream, %0d per victim",
             fillers.size(), stream_pages, victim_pages);

    // More streams than fit, so one always waits for pages. The streams do not post fast
    // enough to hold their share of pages, and each round gives what they leave to fillers.
    run_streams(streams, fit + 12, 128);
    idle(4000);

    for (int round = 0; round < rounds; round++) begin
      tb_comm_cfg cc;
      bit [31:0] value;
      longint unsigned start_cycle;
      peer_victim_comm(62 + round, 2, 0, 0, 2, cc, 32'h7FFF_FFFF, 1);

      // pages the streams leave free go to new fillers, all but the victims' own
      env.sw[0].reg_read(tb_tests_errors::REG_FREE_COUNT, value);
      if (int'(value[8:0]) > 2 * victim_pages + 2)
        post_filler_pages(filler_cc, int'(value[8:0]) - 2 * victim_pages - 2);
      base.victims.delete();
      base.post_victims(cc, 2, 128);

      // the destroy a few cycles after the first victim source data is back
      env.sw[0].reg_write(REG_COMM_ID, 32'(cc.comm));
      start_cycle = tb_cycle;
      while (base.victims[0].src_watch.first_response == 0 &&
             base.victims[1].src_watch.first_response == 0 && tb_cycle - start_cycle < 40000)
      @(posedge env.ctl.clk);
      if (tb_cycle - start_cycle >= 40000) begin
        tb_report::fail($sformatf("round %0d: no victim load came back", round));
        break;
      end
      idle(2 * (round % 16));
      destroy_written(cc.comm);
      env.sw[0].reg_read(tb_tests_errors::REG_FREE_COUNT, value);
      $display(
          "DESTROY load_behind_bank0 round %0d: FREE_COUNT %0d pages right after the destroy, %0d streams live",
          round, value[8:0], stream_live.size());
      base.report($sformatf("load_behind_bank0 round %0d", round), 1'b0);
      base.check_victims(1);
      base.check_aborts_counted(cc.comm);
    end

    stop_streams(100000);
    env.sw[0].destroy(filler_cc.comm);
    errors.finish_all(100000);
  endtask

  // destroy_dead_hostwr_tag_wrap and destroy_dead_wb_plan_tag_wrap

  // Fillers hold 63 context slots and a victim the last one, with AW accepted once every
  // +aw_interval cycles, slower than a barrier completes. The victim is destroyed while its
  // host writes (the block received at the last allgather step) or its write-back (the
  // combined chunk) wait for AW. A storm of p = 1 barriers then runs through the one slot
  // that the destroy frees, so the slot goes through more lives than the incarnation tag
  // counts, with completion entries asking for AW all the time. No byte may land in the
  // victim's destination after its completion.
  task tag_wrap(bit host_write);
    tb_comm_cfg cc;
    tb_comm_cfg filler_cc;
    tb_comm_cfg barrier_cc;
    tb_raw_coll raw;
    tb_packet packet;
    tb_expect barriers[$];
    longint unsigned aw_cycle;
    longint unsigned target;
    bit [31:0] value;
    string label = host_write ? "dead_hostwr_tag_wrap" : "dead_wb_plan_tag_wrap";
    int storm = errors.plusarg_int("barriers", 300);
    int length = host_write ? 32768 : 16384;
    if (cfg.aw_interval == 0) cfg.aw_interval = 100;
    base.start(1);
    env.mem[0].log_writes = 1'b1;
    barrier_cc = env.make_comm(70, 1);
    env.create_comm(barrier_cc);
    check_created(barrier_cc);
    peer_victim_comm(61, 2, 0, 0, 2, filler_cc);
    peer_victim_comm(60, 2, 0, CHUNK_16K, 2, cc, host_write ? 0 : 32'h7FFF_FFFF);
    post_fillers(filler_cc, 63, 128);
    errors.wait_live(0, 63, 40000);
    post_aligned_victim(cc, length, raw);
    errors.wait_live(0, 64, 40000);

    // The partner's data up to the victim's last host write. Halving-doubling splits chunk 0
    // into two 8 KiB blocks, and rank 0 keeps block 0 and receives block 1 at the last step.
    packet = partner_packet(raw, STEP_DOUBLING_BASE, 0, host_write ? 8192 : 16384);
    env.transport.inject(packet, 0, 1);
    errors.wait_taken('{packet}, 20000);
    target = raw.dst;
    if (host_write) begin
      longint unsigned start_cycle = tb_cycle;
      base.wait_sent(raw, STEP_ALLGATHER_BASE, 0, 20000);
      while (!env.mem[0].dst_by_tag[raw.ex.tag].all_acked(
          raw.dst, 8192
      ) && tb_cycle - start_cycle < 20000)
      @(posedge env.ctl.clk);
      packet = partner_packet(raw, STEP_ALLGATHER_BASE, 0, 8192);
      env.transport.inject(packet, 0, 1);
      target = raw.dst + 8192;
    end
    wait_aw(target, host_write ? 8192 : 16384, 0, 20000, aw_cycle);
    if (aw_cycle == 0) begin
      tb_report::fail({label, ": the victim wrote nothing to its destination, the case was missed"
                      });
      return;
    end

    // the destroy right after the first AW, with the rest of the block waiting for AW
    base.read_free(0, value);
    base.destroy(cc.comm, int'(value[8:0]) + base.victim_pages(cc, length), BLOCKS);
    $display(
        "DESTROY %s: first AW into the block at %0d, DESTROY at %0d, AW accepted once every %0d cycles",
        label, aw_cycle, base.written, cfg.aw_interval);
    base.report(label, 1'b1);
    base.check_victims(1);
    base.check_aborts_counted(cc.comm);

    // the barrier storm through the freed slot
    for (int i = 0; i < storm; i++) begin
      tb_coll coll;
      env.start_coll(barrier_cc, OPC_BARRIER, DT_FP32, OP_SUM, 0, 1'b0, 0, 0, 1'b0, 0, coll);
      barriers.push_back(coll.expects[0]);
    end
    env.wait_expects(barriers, 200000);
    $display("DESTROY %s: %0d barriers done %0d cycles after the DESTROY", label, storm,
             tb_cycle - base.written);
    check_no_late_write(raw);

    // the fillers go too, with AW still throttled
    base.victims = fillers;
    base.destroy(filler_cc.comm);
    base.report({label, " fillers"}, 1'b0);
    errors.finish_all(100000);
    idle(2000);
    check_no_late_write(raw);
  endtask

  // destroy_mid_host_write

  // The victim at rank 0 of two runs halving-doubling on 16 KiB chunks, and its partner's
  // block 1 of chunk 0 at the last allgather step goes straight to the destination. The
  // destroy comes after line 40 of that 8 KiB packet, so the burst of lines 32 to 63 is never
  // whole. Meanwhile a halving-doubling communicator of engines 0 and 1 streams its own
  // last-step host writes behind it.
  task mid_host_write();
    tb_comm_cfg cc;
    tb_comm_cfg streams[$];
    tb_comm_cfg again;
    tb_raw_coll raw;
    tb_packet packet;
    tb_expect commits[$];
    longint unsigned start_cycle;
    int stop_line = errors.plusarg_int("stop_line", 40);
    base.start(1);
    env.mem[0].log_writes = 1'b1;
    stream_comms(2, 2, 4, 0, streams);
    peer_victim_comm(60, 2, 0, CHUNK_16K, 2, cc, 0);
    run_streams(streams, 8, 32768);
    idle(3000);

    post_aligned_victim(cc, 32768, raw);
    packet = partner_packet(raw, STEP_DOUBLING_BASE, 0, 8192);
    env.transport.inject(packet, 0, 1);
    errors.wait_taken('{packet}, 20000);
    base.wait_sent(raw, STEP_ALLGATHER_BASE, 0, 20000);

    // the last-step block arrives slowly, and the destroy lands in it
    env.sw[0].reg_write(REG_COMM_ID, 32'(cc.comm));
    packet = partner_packet(raw, STEP_ALLGATHER_BASE, 0, 8192);
    env.transport.rx_gap[0] = 3;
    env.transport.inject(packet, 0, 1);
    start_cycle = tb_cycle;
    while (!(env.transport.rx_current[0] == packet && env.transport.rx_beat[0] >= stop_line + 2) &&
           tb_cycle - start_cycle < 20000)
      @(posedge env.ctl.clk);
    if (env.transport.rx_current[0] != packet) begin
      env.transport.rx_gap[0] = 0;
      tb_report::fail("the victim's last-step packet was not caught on RX, the case was missed");
      return;
    end
    destroy_written(cc.comm);
    begin
      int bursts = 0;
      foreach (env.mem[0].write_log[i]) begin
        if (env.mem[0].write_log[i].accept_cycle <= base.written && env.mem[0].burst_touches(
                env.mem[0].write_log[i], raw.dst + 8192, 8192
            ))
          bursts++;
      end
      $display(
          "DESTROY mid_host_write: DESTROY after line %0d of the last-step packet, %0d write bursts of it issued by then",
          stop_line, bursts);
    end
    errors.wait_taken('{packet}, 20000);
    env.transport.rx_gap[0] = 0;
    base.report("mid_host_write", 1'b0);
    base.check_victims(1);
    base.check_aborts_counted(cc.comm);

    // the streams go on behind the dead burst
    idle(4000);
    stop_streams(100000);
    check_no_late_write(raw);

    // the communicator is created again, which needs the victim's slot to be free
    again = errors.peer_comm(cc.comm, 2, 0);
    again.chunk_code = cc.chunk_code;
    again.window = cc.window;
    again.hd_threshold = 0;
    again.gen = cc.gen + 1;
    errors.commit_peer(again, commits);
    check_created(again);
    env.wait_expects(commits, 20000);
    errors.finish_all(100000);
  endtask

  // destroy_cq_write_latency

  // 52 victims of 4,096 ranks with four pages each and twelve streaming collectives fill
  // every context slot and every page, and the host answers writes 100 to 200 cycles after
  // their last beat (+write_latency). The destroy comes once the victims' source reads are all
  // back, so the 52 abort entries queue behind the streams' write bursts. The bound ends at the
  // last entry's data beat, and the time to its write response is printed next to it.
  task cq_write_latency();
    tb_comm_cfg cc;
    tb_comm_cfg streams[$];
    longint unsigned start_cycle;
    longint unsigned last_entry = 0;
    longint unsigned last_tag = 0;
    longint unsigned from;
    int count = errors.plusarg_int("victims", 52);
    int writes_out;
    bit [31:0] head;
    bit pending;
    base.start(2);
    stream_comms(4, 1, 2, 32'h7FFF_FFFF, streams);
    peer_victim_comm(90, 4096, 5, 1, 2, cc, 32'h7FFF_FFFF, 1);
    run_streams(streams, 64 - count, 16384);
    idle(2000);
    base.post_victims(cc, count, 8192);

    // every victim taken and its source read back
    start_cycle = tb_cycle;
    do begin
      env.sw[0].reg_read(REG_SQ_BASE + RING_STRIDE + SQ_HEAD, head);
      pending = int'(head[15:0]) != env.sw[0].ring_tail[1];
      foreach (base.victims[i]) begin
        if (base.victims[i].src_watch.bursts == 0 || reads_pending(
                base.victims[i].src, base.victims[i].length
            ) != 0)
          pending = 1'b1;
      end
    end while (pending && tb_cycle - start_cycle < 60000);
    if (pending) begin
      tb_report::fail("the victims were not all admitted with their sources read");
      return;
    end
    idle(200);

    // the destroy once the streams have several write bursts out
    env.sw[0].reg_write(REG_COMM_ID, 32'(cc.comm));
    start_cycle = tb_cycle;
    while (env.mem[0].writes_pending() < 6 && tb_cycle - start_cycle < 20000)
      @(posedge env.ctl.clk);
    writes_out = int'(env.mem[0].writes_pending());
    destroy_written(cc.comm);
    $display(
        "DESTROY cq_write_latency: %0d victims, %0d write bursts of the streams outstanding at the DESTROY, write responses %0d to %0d cycles after the last beat",
        count, writes_out, cfg.write_latency, 2 * cfg.write_latency);
    if (writes_out < 6)
      tb_report::fail(
          "fewer than six write bursts were outstanding at the destroy, the case was missed");
    base.report("cq_write_latency", 1'b0);

    // the last entry's write response, printed only
    foreach (base.victims[i]) begin
      longint unsigned tag = base.victims[i].ex.tag;
      if (env.mem[0].cpl_write_cycle.exists(
              tag
          ) && env.mem[0].cpl_write_cycle[tag] > last_entry) begin
        last_entry = env.mem[0].cpl_write_cycle[tag];
        last_tag   = tag;
      end
    end
    idle(4 * cfg.write_latency);
    from = base.written;
    foreach (base.victims[i]) begin
      if (base.victims[i].src_watch.last_response > from)
        from = base.victims[i].src_watch.last_response;
    end
    if (env.mem[0].cpl_ack_cycle.exists(last_tag))
      $display(
          "DESTROY cq_write_latency: last abort entry's write response %0d cycles after the later of the DESTROY and the last AXI response (information)",
          env.mem[0].cpl_ack_cycle[last_tag] - from
      );
    else tb_report::fail("the last abort entry never got its write response");

    base.check_victims(12);
    base.check_aborts_counted(cc.comm);
    stop_streams(100000);
    errors.finish_all(100000);
  endtask

  // destroy_idle_dead_payload

  // A victim of 16 KiB chunks at rank 0 of two, with its source slow to read, is destroyed ten
  // cycles after its first source read went out. Once its abort entry is written and its one
  // abort packet has left, no context is live and none owes abort packets, so STATUS must show
  // IDLE, and QUIESCED once QUIESCE is set, while the dead read is still outstanding.
  task idle_dead_payload();
    tb_comm_cfg cc;
    tb_comm_cfg again;
    tb_raw_coll raw;
    tb_expect commits[$];
    longint unsigned start_cycle;
    longint unsigned done_cycle = 0;
    longint unsigned read_cycle;
    bit [31:0] status;
    int extra = errors.plusarg_int("source_delay", 3000);
    base.start(1);
    peer_victim_comm(60, 2, 0, CHUNK_16K, 2, cc);
    base.post_victims(cc, 1, 16384, extra);
    raw = base.victims[0];
    env.sw[0].reg_write(REG_COMM_ID, 32'(cc.comm));

    start_cycle = tb_cycle;
    while (base.first_read(
        raw.src, raw.length, 0
    ) == 0 && tb_cycle - start_cycle < 20000)
      @(posedge env.ctl.clk);
    read_cycle = base.first_read(raw.src, raw.length, 0);
    if (read_cycle == 0) begin
      tb_report::fail("the victim never read its source");
      return;
    end
    while (tb_cycle < read_cycle + 10) @(posedge env.ctl.clk);
    destroy_written(cc.comm);

    // the entry written and the abort packet gone
    env.wait_expects('{raw.ex}, 20000);
    start_cycle = tb_cycle;
    while (base.abort_packets(raw) == 0 && tb_cycle - start_cycle < 5000) @(posedge env.ctl.clk);
    if (env.mem[0].cpl_write_cycle.exists(raw.ex.tag))
      done_cycle = env.mem[0].cpl_write_cycle[raw.ex.tag];
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src == 0 && pkt.hdr.pkt_type == PKT_ABORT && int'(pkt.hdr.comm) == cc.comm &&
          pkt.last_tx_cycle > done_cycle)
        done_cycle = pkt.last_tx_cycle;
    end
    while (tb_cycle < done_cycle + 16) @(posedge env.ctl.clk);
    if (reads_pending(raw.src, raw.length) == 0)
      tb_report::fail(
          "the abort completion came after the victim's source reads were back, so STATUS was not read with a dead read outstanding");
    read_status(status);
    $display(
        "DESTROY idle_dead_payload: DESTROY at %0d, entry and abort packet out by %0d, STATUS %08h at %0d with %0d dead reads outstanding",
        base.written, done_cycle, status, tb_cycle, reads_pending(raw.src, raw.length));
    if (!status[1] || status[14:8] != 0)
      tb_report::fail($sformatf(
                      "STATUS %08h after the last abort completion and abort packet, expected IDLE and no live context",
                      status
                      ));

    env.sw[0].reg_write(REG_CONTROL, 32'h1);
    read_status(status);
    if (!status[2])
      tb_report::fail($sformatf(
                      "STATUS %08h with QUIESCE set and nothing live, expected QUIESCED", status));
    env.sw[0].reg_write(REG_CONTROL, 32'h0);
    base.check_victims(1);
    base.check_aborts_counted(cc.comm);

    // creating the communicator again, printed against the dead read's return
    again = errors.peer_comm(cc.comm, 2, 0);
    again.chunk_code = cc.chunk_code;
    again.window = cc.window;
    again.gen = cc.gen + 1;
    start_cycle = tb_cycle;
    errors.commit_peer(again, commits);
    check_created(again);
    env.wait_expects(commits, 20000);
    $display(
        "DESTROY idle_dead_payload: the re-creating commit took %0d cycles, %0d dead reads outstanding at its completion (information)",
        commits[0].done_cycle - start_cycle, reads_pending(raw.src, raw.length));
    base.report("idle_dead_payload", 1'b0);
    errors.finish_all(40000);
  endtask

  // destroy_mid_load_slverr

  // A victim at rank 0 of two loads 64 KiB in chunks of 16 KiB. Every read past the first
  // 8 KiB of its source gets SLVERR and comes back 600 cycles later than the others, and the
  // destroy comes as the first good burst returns, so the failed bursts return to a context
  // already aborted. It keeps ABORT_DESTROY, completes once, sends one abort packet, and
  // every failed burst counts in HOST_ERR_COUNT as the interface gives for a load.
  task mid_load_slverr();
    tb_comm_cfg cc;
    tb_raw_coll raw;
    tb_axi_fault fault;
    tb_axi_burst failed[$];
    longint unsigned start_cycle;
    int length = 65536;
    base.start(1);
    errors.check_host_err(0, "before the fault");
    peer_victim_comm(60, 2, 0, CHUNK_16K, 4, cc);
    raw = errors.prepare_raw(cc, length);
    fault = env.mem[0].add_fault(1'b0, raw.src + 8192, length - 8192, tb_host_mem::AXI_RESP_SLVERR,
                                 1000);
    env.mem[0].add_slow(raw.src + 8192, length - 8192, 600);
    begin
      erm_cmd_t cmds[$];
      tb_expect list[$];
      cmds.push_back(raw.cmd);
      errors.post_batch(0, cc.ring, cmds, list);
      raw.ex = list[0];
      raw.ex.allowed = '{ST_ABORT_DESTROY};
      base.victims.push_back(raw);
    end
    env.sw[0].reg_write(REG_COMM_ID, 32'(cc.comm));

    start_cycle = tb_cycle;
    while ((raw.src_watch.first_response == 0 || fault.hits == 0) && tb_cycle - start_cycle < 20000)
      @(posedge env.ctl.clk);
    if (fault.hits == 0) begin
      tb_report::fail("no read of the failing range was issued, the case was missed");
      return;
    end
    destroy_written(cc.comm);
    foreach (fault.bursts[i]) begin
      if (fault.bursts[i].resp_cycle != 0 && fault.bursts[i].resp_cycle < base.written)
        tb_report::fail("a failed read came back before the destroy, the case was missed");
    end

    // every failed burst back, then room for a second completion to show
    start_cycle = tb_cycle;
    while (reads_pending(
        raw.src, length
    ) != 0 && tb_cycle - start_cycle < 20000)
      @(posedge env.ctl.clk);
    env.wait_expects('{raw.ex}, 20000);
    idle(2000);
    $display(
        "DESTROY mid_load_slverr: DESTROY at %0d, %0d failed bursts issued before it, abort entry at %0d",
        base.written, fault.hits, env.mem[0].cpl_write_cycle.exists(raw.ex.tag
        ) ? env.mem[0].cpl_write_cycle[raw.ex.tag] : 0);

    // the model hears of the failed bursts in the order of their responses
    foreach (fault.bursts[i]) begin
      int at = failed.size();
      while (at > 0 && failed[at-1].resp_cycle > fault.bursts[i].resp_cycle) at--;
      failed.insert(at, fault.bursts[i]);
    end
    foreach (failed[i]) begin
      if (failed[i].resp_cycle == 0) continue;
      if (i > 0 && failed[i].resp_cycle == failed[0].resp_cycle)
        errors.addr_candidates.push_back(failed[i].addr);
      errors.model_error(0, tb_tests_errors::AREA_BUFFER, 0, failed[i]);
    end
    errors.check_host_err(0, "after the destroy");
    base.check_victims(1);
    base.check_aborts_counted(cc.comm);
    env.mem[0].clear_faults();
    errors.clear_host_err(0);
    errors.finish_all(40000);
  endtask
endclass
