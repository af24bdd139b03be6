// Destroys with work of the aborted contexts queued in the engine, against the 512-cycle bound

class tb_tests_destroy;
  tb_env env;
  tb_cfg cfg;
  tb_tests_errors errors;

  localparam int unsigned BOUND = 512;
  localparam int unsigned STARTED_PACKET = 129;
  localparam int PAGES = 256;
  localparam int BLOCKS = 64;
  localparam int CONTEXTS = 64;
  localparam bit [31:0] HOLDOFF_DEFAULT = 64;

  // the contexts the next destroy aborts, all on engine 0
  tb_raw_coll victims[$];

  // the destroy: register write, done, pages and blocks back
  longint unsigned written;
  longint unsigned effective;
  longint unsigned free_at;

  // the barrier that post_batch_behind places after the victims, when asked for
  tb_coll barrier;

  // streaming collectives of destroy_under_stream, kept in the object for the forked refill
  tb_coll stream_live[$];
  bit stream_stop;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    errors   = new(env);
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "destroy_queued_load",
        "destroy_postfold_throttled",
        "destroy_dead_work_after_completion",
        "destroy_queued_early_resend",
        "destroy_behind_host_sends",
        "destroy_local_send_prefetched",
        "destroy_during_holdoff",
        "destroy_under_stream",
        "destroy_during_commit_check",
        "destroy_mid_load",
        "destroy_slot_reuse_dead_load",
        "destroy_mid_alloc",
        "destroy_behind_posts"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_destroy tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "destroy_queued_load": queued_load();
      "destroy_postfold_throttled": postfold_throttled();
      "destroy_dead_work_after_completion": dead_work_after_completion();
      "destroy_queued_early_resend": queued_early_resend();
      "destroy_behind_host_sends": behind_host_sends();
      "destroy_local_send_prefetched": local_send_prefetched();
      "destroy_during_holdoff": during_holdoff();
      "destroy_under_stream": under_stream();
      "destroy_during_commit_check": during_commit_check();
      "destroy_mid_load": mid_load();
      "destroy_slot_reuse_dead_load": slot_reuse_dead_load();
      "destroy_mid_alloc": mid_alloc();
      "destroy_behind_posts": behind_posts();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  // common steps

  // Victims talk to silent endpoints, so their packets belong to no modelled collective.
  task start(int rings = 1);
    errors.start(rings, 7, 8);
    env.mem[0].log_reads = 1'b1;
    env.sb.allow_unknown_packets = 1'b1;
    env.peer.model = null;
    victims.delete();
  endtask

  task idle(int unsigned cycles);
    repeat (cycles) @(posedge env.ctl.clk);
  endtask

  // engine 0 at one rank of a communicator whose other ranks never send
  task victim_comm(int comm, int nranks, int rank, int chunk_code, int window,
                   output tb_comm_cfg cc, input int hd_threshold = 32'h7FFF_FFFF,
                   input int ring = 0);
    cc = errors.peer_comm(comm, nranks, rank);
    cc.chunk_code = chunk_code;
    cc.window = window;
    cc.hd_threshold = hd_threshold;
    cc.ring = ring;
    env.create_comm(cc);
  endtask

  // Victim collectives with one doorbell. Their sources read +extra cycles slower.
  task post_victims(tb_comm_cfg cc, int count, int length, int unsigned extra = 0);
    tb_raw_coll batch[$];
    erm_cmd_t   cmds [$];
    tb_expect   list [$];
    for (int i = 0; i < count; i++) begin
      tb_raw_coll raw = errors.prepare_raw(cc, length);
      if (extra != 0) env.mem[0].add_slow(raw.src, length, extra);
      batch.push_back(raw);
      cmds.push_back(raw.cmd);
    end
    errors.post_batch(0, cc.ring, cmds, list);
    foreach (batch[i]) begin
      batch[i].ex = list[i];
      batch[i].ex.allowed = '{ST_ABORT_DESTROY};
      victims.push_back(batch[i]);
    end
  endtask

  // A two-rank communicator of engines 0 and 1 for the other contexts
  task other_comm(int comm, int chunk_code, int window, output tb_comm_cfg cc);
    cc = env.make_comm(comm, 2);
    cc.chunk_code = chunk_code;
    cc.window = window;
    env.create_comm(cc);
  endtask

  // Rank 0 only, so the context holds its pages until rank 1 posts in release_half.
  task post_half(tb_comm_cfg cc, int length, int unsigned extra, ref tb_coll held[$]);
    tb_coll coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
    if (extra != 0) env.mem[0].add_slow(coll.src[0], length, extra);
    env.post_member(cc, coll, 0);
    held.push_back(coll);
  endtask

  task release_half(tb_comm_cfg comms[$], tb_coll held[$]);
    foreach (held[i]) begin
      foreach (comms[c]) begin
        if (comms[c].comm == held[i].comm) begin
          env.post_member(comms[c], held[i], 1);
          break;
        end
      end
    end
  endtask

  // NOPs up to the next multiple of eight slots, so the next eight commands come in one fetch
  task align_ring(int ring);
    erm_cmd_t cmds[$];
    tb_expect list[$];
    while (((env.sw[0].ring_tail[ring] + cmds.size()) & 7) != 0)
      cmds.push_back(env.sw[0].make_cmd(OPC_NOP, 0, 0));
    if (cmds.size() == 0) return;
    errors.post_batch(0, ring, cmds, list);
    env.wait_expects(list, 20000);
  endtask

  // Rank 0 of other collectives and then victims, all with one doorbell. Taking the commands
  // in one fetch matters, because the others' slow loads soon hold every AXI read slot and a
  // later fetch would wait for them. A barrier of barrier_cc, rank 0 only, may follow the victims.
  task post_batch_behind(tb_comm_cfg others[$], int count, int length, int unsigned extra,
                         tb_comm_cfg cc, int victim_count, int victim_length, ref tb_coll held[$],
                         input bit page_aligned = 1'b0, input tb_comm_cfg barrier_cc = null);
    erm_cmd_t cmds[$];
    tb_expect list[$];
    tb_coll batch[$];
    tb_raw_coll raws[$];
    barrier = null;
    for (int i = 0; i < count; i++) begin
      tb_coll coll;
      if (page_aligned) env.sw[0].next_addr = (env.sw[0].next_addr + 4095) & ~64'hFFF;
      coll = env.prepare_coll(others[i%others.size()], OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
      if (extra != 0) env.mem[0].add_slow(coll.src[0], length, extra);
      batch.push_back(coll);
      cmds.push_back(coll.cmds[0]);
    end
    for (int i = 0; i < victim_count; i++) begin
      tb_raw_coll raw = errors.prepare_raw(cc, victim_length);
      raws.push_back(raw);
      cmds.push_back(raw.cmd);
    end
    if (barrier_cc != null) begin
      barrier = env.prepare_coll(barrier_cc, OPC_BARRIER, DT_FP32, OP_SUM, 0);
      batch.push_back(barrier);
      cmds.push_back(barrier.cmds[0]);
    end
    errors.post_batch(0, 0, cmds, list);
    foreach (batch[i]) begin
      tb_coll   coll = batch[i];
      tb_expect ex = list[i < count ? i : i + victim_count];
      ex.rank = 0;
      coll.expects[0] = ex;
      coll.gen = ex.gen;
      coll.seq = ex.seq;
      erm_dpi_coll_set_key(coll.model, coll.comm, ex.gen, ex.seq);
      if (ex.allowed[0] == ST_OK) begin
        env.sb.add_coll(coll);
        ex.coll = coll;
      end
      coll.posted++;
      if (coll != barrier) held.push_back(coll);
    end
    foreach (raws[i]) begin
      raws[i].ex = list[count+i];
      raws[i].ex.allowed = '{ST_ABORT_DESTROY};
      victims.push_back(raws[i]);
    end
  endtask

  // pages that the model reserves for one collective
  static function int reserved_pages(tb_comm_cfg cc, int length);
    chandle model = erm_dpi_coll_new(
        cc.nranks,
        1024 << cc.chunk_code,
        cc.window,
        cc.hd_threshold,
        length,
        int'(DT_FP32),
        int'(OP_SUM),
        0,
        0,
        cc.comm,
        0,
        0
    );
    int pages = erm_dpi_coll_info(model, INFO_PAGES);
    erm_dpi_coll_free(model);
    return pages;
  endfunction

  task read_free(int e, output bit [31:0] value);
    env.sw[e].reg_read(tb_tests_errors::REG_FREE_COUNT, value);
  endtask

  // the engine sent a data packet of this collective at this step and chunk
  function bit sent_data(int e, int comm, int gen, int seq, int step, int chunk);
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src != e || pkt.hdr.pkt_type != PKT_DATA) continue;
      if (int'(pkt.hdr.comm) == comm && int'(pkt.hdr.gen) == gen && int'(pkt.hdr.seq) == seq &&
          int'(pkt.hdr.step) == step && int'(pkt.hdr.chunk) == chunk)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task wait_sent(tb_raw_coll raw, int step, int chunk, int unsigned limit);
    longint unsigned start_cycle = tb_cycle;
    while (!sent_data(
        0, raw.comm, raw.ex.gen, raw.ex.seq, step, chunk
    )) begin
      if (tb_cycle - start_cycle > limit) begin
        tb_report::fail($sformatf(
                        "comm %0d seq %0d sent no step %0d chunk %0d within %0d cycles",
                        raw.comm,
                        raw.ex.seq,
                        step,
                        chunk,
                        limit
                        ));
        return;
      end
      @(posedge env.ctl.clk);
    end
  endtask

  // data packets of a victim that had left by the given cycle
  function int data_sent_by(tb_raw_coll raw, longint unsigned cycle);
    int total = 0;
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src != raw.engine || pkt.hdr.pkt_type != PKT_DATA || pkt.sent_cycle > cycle) continue;
      if (int'(pkt.hdr.comm) == raw.comm && int'(pkt.hdr.seq) == raw.ex.seq) total++;
    end
    return total;
  endfunction

  // read bursts of engine 0 that touch a range, accepted in a window of cycles
  function int reads_between(longint unsigned addr, int length, longint unsigned first,
                             longint unsigned last);
    int total = 0;
    foreach (env.mem[0].read_log_addr[i]) begin
      longint unsigned at = env.mem[0].read_log_addr[i];
      longint unsigned cycle = env.mem[0].read_log_cycle[i];
      if (at + LINE_BYTES <= addr || at >= addr + longint'(length)) continue;
      if (cycle >= first && cycle <= last) total++;
    end
    return total;
  endfunction

  // the first read burst of engine 0 at or after a cycle that touches a range, 0 when none
  function longint unsigned first_read(longint unsigned addr, int length, longint unsigned after);
    foreach (env.mem[0].read_log_addr[i]) begin
      longint unsigned at = env.mem[0].read_log_addr[i];
      if (env.mem[0].read_log_cycle[i] < after) continue;
      if (at + LINE_BYTES <= addr || at >= addr + longint'(length)) continue;
      return env.mem[0].read_log_cycle[i];
    end
    return 0;
  endfunction

  // read bursts of engine 0 into a range that still wait for their last beat
  function int reads_pending(longint unsigned addr, int unsigned bytes);
    int total = 0;
    foreach (env.mem[0].read_q[id]) begin
      for (int k = 0; k < env.mem[0].read_q[id].size(); k++) begin
        if (env.mem[0].burst_touches(env.mem[0].read_q[id][k], addr, bytes)) total++;
      end
    end
    return total;
  endfunction

  // a header-only packet from a silent endpoint, a retry or the like
  function tb_packet control_packet(int src, pkt_type_e kind, tb_raw_coll raw, int step, int chunk,
                                    int src_rank);
    tb_packet pkt = new();
    erm_hdr_t hdr = '0;
    hdr.pkt_type = kind;
    hdr.comm = comm_id_t'(raw.comm);
    hdr.gen = gen_t'(raw.ex.gen);
    hdr.seq = seq_t'(raw.ex.seq);
    hdr.step = step_t'(step);
    hdr.chunk = chunk_t'(chunk);
    hdr.src_rank = rank_t'(src_rank);
    pkt.src = src;
    pkt.set_header(hdr);
    return pkt;
  endfunction

  task wait_retry_taken(int comm, int unsigned expected, int unsigned limit);
    int unsigned value = 0;
    longint unsigned start_cycle = tb_cycle;
    while (value < expected) begin
      errors.count(0, comm, CNT_RETRY_RCVD, value);
      if (tb_cycle - start_cycle > limit) begin
        tb_report::fail(
            $sformatf(
            "comm %0d: RETRY_RCVD %0d after %0d cycles, expected %0d", comm, value, limit, expected
            ));
        return;
      end
    end
  endtask

  // the destroy and its measurement

  // DESTROY on engine 0, with TX ready from the write on. When pages is 0 or more, FREE_COUNT
  // is read back to back until it shows that many pages and blocks.
  task destroy(int comm, int pages = -1, int blocks = BLOCKS);
    bit [31:0] status;
    bit [31:0] value;
    env.transport.tx_hold[0]  = 1'b0;
    env.transport.tx_stall[0] = 0;
    env.sw[0].reg_write(REG_COMM_ID, 32'(comm));
    env.sw[0].reg_write(REG_COMM_CMD, 32'(COMM_CMD_DESTROY));
    written = env.axil[0].accepted_at;
    env.sw[0].wait_comm_idle(status);
    effective = tb_cycle;
    erm_dpi_destroy(env.sw[0].model, comm);
    free_at = 0;
    if (pages < 0) return;
    while (tb_cycle - written < 20000) begin
      read_free(0, value);
      if (int'(value[8:0]) == pages && int'(value[22:16]) == blocks) begin
        free_at = tb_cycle;
        break;
      end
    end
    if (free_at == 0)
      tb_report::fail($sformatf(
                      "FREE_COUNT %08h 20000 cycles after the destroy, expected %0d pages and %0d blocks",
                      value,
                      pages,
                      blocks
                      ));
  endtask

  // pages held by the victims, for FREE_COUNT once they are gone
  function int victim_pages(tb_comm_cfg cc, int length);
    int total = 0;
    foreach (victims[i]) if (victims[i].comm == cc.comm) total += reserved_pages(cc, length);
    return total;
  endfunction

  // a p = 1 collective on engine 0 that must reserve exactly want pages
  task post_follower(tb_comm_cfg follow, int want, output tb_coll follower);
    env.create_comm(follow);
    follower = env.prepare_coll(follow, OPC_ALLREDUCE, DT_FP32, OP_SUM, want * 1024);
    if (erm_dpi_coll_info(follower.model, INFO_PAGES) != want)
      tb_report::fail($sformatf(
                      "testbench: follower reserves %0d pages, not %0d",
                      erm_dpi_coll_info(
                          follower.model, INFO_PAGES
                      ),
                      want
                      ));
    env.post_member(follow, follower, 0);
  endtask

  // The abort entries and the page free against the bound, counted from the later of the
  // DESTROY write, the last AXI response to the victims' buffers and ready_from. A data
  // packet of a victim that had started adds 129 cycles.
  task report(string label, bit free_graded, longint unsigned ready_from = 0);
    longint unsigned last_response = 0;
    longint unsigned last_entry = 0;
    longint unsigned from;
    longint unsigned entry_took;
    longint unsigned free_took;
    int unsigned bound = BOUND;
    bit started = 1'b0;
    tb_expect list[$];
    foreach (victims[i]) list.push_back(victims[i].ex);
    env.wait_expects(list, 40000);
    foreach (victims[i]) begin
      tb_raw_coll raw = victims[i];
      if (raw.src_watch.last_request > effective || raw.dst_watch.last_request > effective)
        tb_report::fail($sformatf(
                        "destroy %s: comm %0d seq %0d issued an AXI burst %0d cycles after the destroy",
                        label,
                        raw.comm,
                        raw.ex.seq,
                        (raw.src_watch.last_request > raw.dst_watch.last_request ?
                         raw.src_watch.last_request : raw.dst_watch.last_request) - effective
                        ));
      if (raw.src_watch.last_response > last_response) last_response = raw.src_watch.last_response;
      if (raw.dst_watch.last_response > last_response) last_response = raw.dst_watch.last_response;
      if (env.mem[0].cpl_write_cycle.exists(
              raw.ex.tag
          ) && env.mem[0].cpl_write_cycle[raw.ex.tag] > last_entry)
        last_entry = env.mem[0].cpl_write_cycle[raw.ex.tag];
      foreach (env.transport.tx_log[k]) begin
        tb_packet pkt = env.transport.tx_log[k];
        if (pkt.src == 0 && pkt.hdr.pkt_type == PKT_DATA && int'(pkt.hdr.comm) == raw.comm &&
            int'(pkt.hdr.seq) == raw.ex.seq && pkt.sent_cycle <= effective &&
            pkt.last_tx_cycle >= written)
          started = 1'b1;
      end
    end
    if (env.transport.tx_partial[0] != null && int'(env.transport.tx_partial[0].hdr.comm) ==
        (victims.size() != 0 ? victims[0].comm : -1))
      started = 1'b1;
    if (started) bound += STARTED_PACKET;
    from = written;
    if (last_response > from) from = last_response;
    if (ready_from > from) from = ready_from;
    entry_took = last_entry > from ? last_entry - from : 0;
    free_took  = free_at > from ? free_at - from : 0;
    $display(
        "DESTROY %s: DESTROY at %0d, last AXI response of its contexts at %0d, last abort entry %0d cycles and %s after the later of the two, bound %0d%s",
        label, written, last_response, entry_took, free_graded ? $sformatf
        ("pages and blocks back %0d cycles", free_took)
        : "FREE_COUNT checked once the other contexts are done,", bound,
        started ? " (a data packet had started)" : "");
    if (last_entry == 0) tb_report::fail({"destroy ", label, ": no abort entry written"});
    if (entry_took > bound)
      tb_report::miss(figure_key("destroy_entry", label), $sformatf("%0d", entry_took), bound);
    if (free_graded && free_at == 0)
      tb_report::fail({"destroy ", label, ": FREE_COUNT never showed the pages and blocks back"});
    else if (free_graded && free_took > bound)
      tb_report::miss(figure_key("destroy_free", label), $sformatf("%0d", free_took), bound);
  endtask

  // A figure's key for a label: the label's words joined by underscores, leaving out counts
  // such as a round number, so that the key stays the same from run to run.
  static function string figure_key(string figure, string label);
    string key = figure;
    int start = 0;
    bit count = 1'b1;
    for (int i = 0; i <= label.len(); i++) begin
      if (i == label.len() || label[i] == " ") begin
        if (i > start && !count) key = {key, "_", label.substr(start, i - 1)};
        start = i + 1;
        count = 1'b1;
      end else if (label[i] < "0" || label[i] > "9") begin
        count = 1'b0;
      end
    end
    return key;
  endfunction

  function int abort_packets(tb_raw_coll raw);
    int total = 0;
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src == raw.engine && pkt.hdr.pkt_type == PKT_ABORT && int'(pkt.hdr.comm) == raw.comm &&
          int'(pkt.hdr.seq) == raw.ex.seq)
        total++;
    end
    return total;
  endfunction

  // No victim sent data or read its source after the destroy, and each sent its abort packets.
  // Those may still be leaving after the bound, at most one every second cycle.
  task check_victims(int partners, status_e reason = ST_ABORT_DESTROY);
    longint unsigned start_cycle = tb_cycle;
    int unsigned limit = 4 * partners * victims.size() + 2000;
    foreach (victims[i]) begin
      while (abort_packets(victims[i]) < partners &&
             tb_cycle - start_cycle < limit) repeat (16) @(posedge env.ctl.clk);
    end
    foreach (victims[i]) begin
      tb_raw_coll raw = victims[i];
      int late = reads_between(raw.src, raw.length, effective + 1, tb_cycle);
      if (late != 0)
        tb_report::fail($sformatf(
                        "comm %0d seq %0d: %0d source reads issued after the destroy",
                        raw.comm,
                        raw.ex.seq,
                        late
                        ));
      errors.check_aborted(raw, effective, partners, reason);
    end
  endtask

  task check_aborts_counted(int comm);
    int unsigned aborts, completions;
    errors.count(0, comm, CNT_ABORT, aborts);
    errors.count(0, comm, CNT_COMPLETION, completions);
    if (aborts != victims.size() || completions != 0)
      tb_report::fail($sformatf(
                      "comm %0d after the destroy: ABORT %0d, COMPLETION %0d, expected %0d and 0",
                      comm,
                      aborts,
                      completions,
                      victims.size()
                      ));
  endtask

  task finish(int unsigned limit = 200000);
    errors.finish_all(limit);
  endtask

  static function void note_case(string kind);
    if (tb_cov::current != null) tb_cov::current.destroy_case(kind);
  endfunction

  // destroy_queued_load

  // Host sends of other contexts fill the packet builder's send queue ahead of victim S's
  // sends while engine 0's TX is held. Then seven other contexts start five slow loads each,
  // 32 on AXI and the rest in the DMA engine's load intake, and victim Q's loads queue behind
  // them.
  // Rank 1 of the others posts only after the measurement, so their pages stay put and
  // FREE_COUNT has a known value to come back to.
  task queued_load();
    tb_comm_cfg cc;
    tb_comm_cfg others[$];
    tb_coll held[$];
    tb_port_watch loads[$];
    tb_raw_coll queued_send;
    tb_raw_coll queued_load_ctx;
    tb_comm_cfg loaders_comms[$];
    int senders = 16;
    int length = 8192;
    int ahead = 0;
    int pages;
    start();
    victim_comm(50, 2, 0, 0, 4, cc);
    for (int i = 0; i < 8; i++) begin
      tb_comm_cfg other;
      other_comm(10 + i, 0, i < 4 ? 4 : 10, other);
      others.push_back(other);
      if (i >= 4) loaders_comms.push_back(other);
    end
    env.transport.tx_hold[0] = 1'b1;

    // host sends first, then victim S behind them
    for (int i = 0; i < senders; i++) post_half(others[i%4], length, 0, held);
    post_victims(cc, 1, length);
    queued_send = victims[0];
    errors.wait_live(0, senders + 1, 40000);
    while (queued_send.src_watch.bursts == 0) @(posedge env.ctl.clk);
    idle(2 * (cfg.read_latency + cfg.read_jitter));

    // seven others with five slow loads each, then victim Q, in one fetch
    align_ring(0);
    post_batch_behind(loaders_comms, 7, length, 6000, cc, 1, length, held);
    queued_load_ctx = victims[1];
    for (int i = senders; i < held.size(); i++)
      loads.push_back(errors.monitor[0].watch(held[i].src[0], length));
    errors.wait_live(0, senders + 9, 40000);
    idle(200);

    if (reads_between(queued_load_ctx.src, length, 0, tb_cycle) != 0)
      tb_report::fail("victim Q read its source before the destroy, the case was missed");
    else note_case("queued_load");
    if (data_sent_by(queued_send, tb_cycle) != 0)
      tb_report::fail("victim S sent data before the destroy, the case was missed");
    else note_case("queued_send");
    foreach (loads[i]) if (loads[i].bursts == 0) ahead += loaders_comms[0].window / 2;
    $display("DESTROY queued_load: %0d loads of other contexts ahead of victim Q at the destroy",
             ahead);
    if (ahead < 32)
      tb_report::fail(
          $sformatf(
          "only %0d loads of other contexts were ahead of victim Q, the case needs 32", ahead));

    pages = victim_pages(cc, length);
    begin
      bit [31:0] value;
      read_free(0, value);
      destroy(cc.comm, int'(value[8:0]) + pages, int'(value[22:16]));
    end
    report("queued_load", 1'b1);
    check_victims(1);
    check_aborts_counted(cc.comm);
    foreach (loads[i]) errors.monitor[0].unwatch(loads[i]);
    release_half(others, held);
    finish();
  endtask

  // destroy_postfold_throttled

  // p = 3 on engines 0 to 2 with 16 KiB chunks. Rank 0 sends the post-fold to rank 1 with TX
  // ready on a fifth of the cycles, and a collective of another communicator on engine 0 waits
  // for every page. The destroy comes in the first post-fold packet, so rank 1 can only end
  // with an abort.
  task postfold_throttled();
    tb_comm_cfg cc;
    tb_comm_cfg whole;
    tb_coll coll;
    tb_coll follower;
    tb_port_watch src_watch;
    tb_port_watch dst_watch;
    tb_packet packet;
    longint unsigned start_cycle;
    longint unsigned ready_from;
    longint unsigned last_response;
    longint unsigned entry;
    longint unsigned from;
    int unsigned bound = BOUND + STARTED_PACKET;
    if (!errors.need_engines(3)) return;
    start();
    cc = env.make_comm(30, 3);
    cc.chunk_code = CHUNK_16K;
    cc.window = 4;
    env.create_comm(cc);
    whole = env.make_comm(31, 1);
    whole.chunk_code = CHUNK_16K;
    whole.window = 16;
    env.create_comm(whole);

    env.transport.tx_stall[0] = 80;
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4 * 16384);
    follower = env.prepare_coll(whole, OPC_ALLREDUCE, DT_FP32, OP_SUM, 256 * 1024);
    src_watch = errors.monitor[0].watch(coll.src[0], coll.length);
    dst_watch = errors.monitor[0].watch(coll.dst[0], coll.length);
    for (int rank = 0; rank < 3; rank++) env.post_member(cc, coll, rank);
    env.post_member(whole, follower, 0);
    coll.expects[0].allowed = '{ST_ABORT_DESTROY};
    coll.expects[1].allowed = '{ST_PEER_ABORT};
    coll.expects[2].allowed = '{ST_OK, ST_PEER_ABORT};

    // the first post-fold packet of rank 0 under way
    start_cycle = tb_cycle;
    forever begin
      packet = env.transport.tx_partial[0];
      if (packet != null && int'(packet.hdr.comm) == cc.comm && packet.hdr.step == STEP_POSTFOLD &&
          packet.data.size() >= 4)
        break;
      if (tb_cycle - start_cycle > 100000) begin
        tb_report::fail("rank 0 sent no post-fold packet");
        env.transport.tx_stall[0] = 0;
        return;
      end
      @(posedge env.ctl.clk);
    end
    note_case("started_packet");
    $display("DESTROY postfold_throttled: destroy at payload beat %0d of %0d",
             packet.data.size() - 1, packet.hdr.payload_bytes / LINE_BYTES);
    if (first_read(follower.src[0], follower.length, 0) != 0)
      tb_report::fail("the follower started before the destroy, the case was missed");

    // TX stays throttled for 400 cycles after the destroy, then accepts
    begin
      bit [31:0] status;
      env.sw[0].reg_write(REG_COMM_ID, 32'(cc.comm));
      env.sw[0].reg_write(REG_COMM_CMD, 32'(COMM_CMD_DESTROY));
      written = env.axil[0].accepted_at;
      env.sw[0].wait_comm_idle(status);
      effective = tb_cycle;
      erm_dpi_destroy(env.sw[0].model, cc.comm);
    end
    while (tb_cycle < written + 400) @(posedge env.ctl.clk);
    env.transport.tx_stall[0] = 0;
    ready_from = tb_cycle;
    env.wait_expects(coll.expects, 40000);
    while (first_read(
        follower.src[0], follower.length, written
    ) == 0 && tb_cycle - written < 40000)
      @(posedge env.ctl.clk);
    free_at = first_read(follower.src[0], follower.length, written);

    // the follower needs every page, so its first source read shows them all free
    if (src_watch.last_request > effective || dst_watch.last_request > effective)
      tb_report::fail("destroy postfold_throttled: rank 0 issued an AXI burst after the destroy");
    last_response = src_watch.last_response > dst_watch.last_response ?
        src_watch.last_response : dst_watch.last_response;
    entry = env.mem[0].cpl_write_cycle.exists(coll.expects[0].tag) ?
        env.mem[0].cpl_write_cycle[coll.expects[0].tag] : 0;
    from = written;
    if (last_response > from) from = last_response;
    if (ready_from > from) from = ready_from;
    $display(
        "DESTROY postfold_throttled: DESTROY at %0d, last AXI response of rank 0 at %0d, TX ready again at %0d, abort entry %0d cycles and every page free %0d cycles after the latest of the three, bound %0d (a data packet had started)",
        written, last_response, ready_from, entry > from ? entry - from : 0,
        free_at > from ? free_at - from : 0, bound);
    if (entry == 0 || (entry > from && entry - from > bound))
      tb_report::fail($sformatf(
                      "destroy postfold_throttled: abort entry %0d cycles late, bound %0d",
                      entry > from ? entry - from : 0,
                      bound
                      ));
    if (free_at == 0 || (free_at > from && free_at - from > bound))
      tb_report::fail($sformatf(
                      "destroy postfold_throttled: follower's first read %0d cycles late, bound %0d",
                      free_at > from ? free_at - from : 0,
                      bound
                      ));
    errors.monitor[0].unwatch(src_watch);
    errors.monitor[0].unwatch(dst_watch);
    finish();
  endtask

  // destroy_dead_work_after_completion

  // Four victims of 4,096 ranks queue their loads behind eight slow loads of each of four
  // other contexts, which hold every AXI read slot. Each victim owes 12 abort packets after its completion, so its slot stays taken
  // for a while after it, and once FREE_COUNT shows the victims' pages free a p = 1 follower
  // that needs exactly those pages and the free ones is admitted into them. The victims' dead
  // loads still wait behind the slow loads then. Had one gone ahead, it would read the
  // victim's source or land in the follower's pages.
  task dead_work_after_completion();
    tb_comm_cfg cc;
    tb_comm_cfg others[$];
    tb_comm_cfg follow;
    tb_coll held[$];
    tb_coll follower;
    bit [31:0] value;
    int pages;
    int want;
    start();
    victim_comm(60, 4096, 5, 0, 2, cc);
    for (int i = 0; i < 4; i++) begin
      tb_comm_cfg other;
      other_comm(10 + i, 0, 16, other);
      others.push_back(other);
    end
    align_ring(0);
    post_batch_behind(others, 4, 16384, 6000, cc, 4, 8192, held);
    errors.wait_live(0, 8, 40000);
    idle(200);
    foreach (victims[i]) begin
      if (reads_between(victims[i].src, victims[i].length, 0, tb_cycle) != 0) begin
        tb_report::fail("a victim read its source before the destroy, the case was missed");
        break;
      end
    end
    note_case("queued_load");

    pages = victim_pages(cc, 8192);
    read_free(0, value);
    want = int'(value[8:0]) + pages;
    destroy(cc.comm, want, int'(value[22:16]));
    report("dead_work_after_completion", 1'b1);

    // a follower of exactly the pages now free, while the dead loads still wait
    follow = env.make_comm(70, 1);
    follow.chunk_code = 0;
    while (follow.chunk_code < 4 &&
           ((want >> follow.chunk_code) > 63 || (want % (1 << follow.chunk_code)) != 0))
      follow.chunk_code++;
    follow.window = want >> follow.chunk_code;
    post_follower(follow, want, follower);
    env.wait_expects(follower.expects, 100000);
    check_victims(12);
    check_aborts_counted(cc.comm);
    release_half(others, held);
    finish();
  endtask

  // destroy_queued_early_resend

  // A halving-doubling victim at rank 0 of four, four chunks of 1 KiB, has sent the early
  // step-0 halves of all four. With engine 0's TX held and host sends of other contexts queued,
  // a retry for chunk 2's comes in, so its resend waits out the holdoff and then queues behind
  // them when the destroy comes.
  task queued_early_resend();
    tb_comm_cfg cc;
    tb_comm_cfg others[$];
    tb_coll held[$];
    tb_raw_coll raw;
    tb_packet retry;
    int pages;
    start();
    victim_comm(52, 4, 0, 0, 4, cc, 0);
    for (int i = 0; i < 4; i++) begin
      tb_comm_cfg other;
      other_comm(10 + i, CHUNK_16K, 2, other);
      others.push_back(other);
    end
    post_victims(cc, 1, 4096);
    raw = victims[0];
    for (int chunk = 0; chunk < 4; chunk++) wait_sent(raw, STEP_DOUBLING_BASE, chunk, 20000);

    env.transport.tx_hold[0] = 1'b1;
    for (int i = 0; i < 4; i++) post_half(others[i], 15 * 1024, 0, held);
    errors.wait_live(0, 5, 20000);
    idle(3 * (cfg.read_latency + cfg.read_jitter));
    retry = control_packet(PEER_BASE + 2, PKT_RETRY, raw, STEP_DOUBLING_BASE, 2, 2);
    env.transport.inject(retry, 0, 1);
    wait_retry_taken(cc.comm, 1, 5000);
    idle(HOLDOFF_DEFAULT + 200);
    if (data_sent_by(raw, tb_cycle) != 4)
      tb_report::fail("the victim's sends are not as the case needs them");
    else note_case("queued_send");

    pages = victim_pages(cc, 4096);
    begin
      bit [31:0] value;
      read_free(0, value);
      destroy(cc.comm, int'(value[8:0]) + pages, int'(value[22:16]));
    end
    report("queued_early_resend", 1'b1);
    check_victims(2);
    check_aborts_counted(cc.comm);
    release_half(others, held);
    finish();
  endtask

  // destroy_behind_host_sends

  // Three 16 KiB host packets of other communicators wait with engine 0's TX held, and the
  // victim's own host send queues behind them with its payload read in request order.
  task behind_host_sends();
    tb_comm_cfg cc;
    tb_comm_cfg others[$];
    tb_coll held[$];
    tb_raw_coll raw;
    int pages;
    start();
    victim_comm(53, 2, 0, CHUNK_16K, 2, cc);
    for (int i = 0; i < 3; i++) begin
      tb_comm_cfg other;
      other_comm(10 + i, CHUNK_16K, 2, other);
      others.push_back(other);
    end
    env.transport.tx_hold[0] = 1'b1;
    for (int i = 0; i < 3; i++) post_half(others[i], 16384, 0, held);
    errors.wait_live(0, 3, 20000);
    idle(2 * (cfg.read_latency + cfg.read_jitter));
    post_victims(cc, 1, 16384);
    raw = victims[0];
    errors.wait_live(0, 4, 20000);
    while (raw.src_watch.bursts == 0) @(posedge env.ctl.clk);
    idle(cfg.read_latency + cfg.read_jitter);
    if (data_sent_by(raw, tb_cycle) != 0)
      tb_report::fail("the victim sent data before the destroy, the case was missed");
    else note_case("queued_send");

    pages = victim_pages(cc, 16384);
    begin
      bit [31:0] value;
      read_free(0, value);
      destroy(cc.comm, int'(value[8:0]) + pages, int'(value[22:16]));
    end
    report("behind_host_sends", 1'b1);
    check_victims(1);
    check_aborts_counted(cc.comm);
    release_half(others, held);
    finish();
  endtask

  // destroy_local_send_prefetched

  // Doubling at rank 0 of four: the victim has sent its step-0 chunk, and the partner's chunk,
  // injected once eight host packets of other contexts wait with TX held, releases the step-1
  // send from scratch behind them.
  task local_send_prefetched();
    tb_comm_cfg cc;
    tb_comm_cfg others[$];
    tb_coll held[$];
    tb_raw_coll raw;
    tb_packet partner;
    int pages;
    start();
    victim_comm(54, 4, 0, 0, 2, cc);
    for (int i = 0; i < 4; i++) begin
      tb_comm_cfg other;
      other_comm(10 + i, CHUNK_16K, 2, other);
      others.push_back(other);
    end
    post_victims(cc, 1, 1024);
    raw = victims[0];
    wait_sent(raw, STEP_DOUBLING_BASE, 0, 20000);

    env.transport.tx_hold[0] = 1'b1;
    for (int i = 0; i < 8; i++) post_half(others[i%4], 15 * 1024, 0, held);
    errors.wait_live(0, 9, 20000);
    idle(3 * (cfg.read_latency + cfg.read_jitter));
    partner = errors.data_packet(PEER_BASE + 1, cc.comm, raw.ex.gen, raw.ex.seq, STEP_DOUBLING_BASE,
                                 0, 1024, 1);
    env.transport.inject(partner, 0, 1);
    errors.wait_taken('{partner}, 5000);
    idle(200);
    if (data_sent_by(raw, tb_cycle) != 1)
      tb_report::fail("the victim's sends are not as the case needs them");
    else note_case("queued_send");

    pages = victim_pages(cc, 1024);
    begin
      bit [31:0] value;
      read_free(0, value);
      destroy(cc.comm, int'(value[8:0]) + pages, int'(value[22:16]));
    end
    report("local_send_prefetched", 1'b1);
    check_victims(2);
    check_aborts_counted(cc.comm);
    release_half(others, held);
    finish();
  endtask

  // destroy_during_holdoff

  // A retry for the victim's first send arrives with RETRY_HOLDOFF at 4,000 cycles, and the
  // destroy comes while the resend waits out the holdoff.
  task during_holdoff();
    tb_comm_cfg cc;
    tb_comm_cfg others[$];
    tb_coll held[$];
    tb_raw_coll raw;
    tb_packet retry;
    longint unsigned retry_cycle;
    int holdoff = errors.plusarg_int("holdoff", 4000);
    int pages;
    start();
    victim_comm(55, 2, 0, 0, 2, cc);
    begin
      tb_comm_cfg other;
      other_comm(10, 0, 4, other);
      others.push_back(other);
    end
    env.sw[0].reg_write(REG_RETRY_HOLDOFF, 32'(holdoff));
    post_half(others[0], 8192, 0, held);
    post_victims(cc, 1, 2048);
    raw = victims[0];
    wait_sent(raw, STEP_DOUBLING_BASE, 0, 20000);

    retry = control_packet(PEER_BASE + 1, PKT_RETRY, raw, STEP_DOUBLING_BASE, 0, 1);
    env.transport.inject(retry, 0, 1);
    wait_retry_taken(cc.comm, 1, 5000);
    retry_cycle = retry.delivered_cycle;
    idle(300);
    if (tb_cycle - retry_cycle >= longint'(holdoff))
      tb_report::fail("the holdoff ended before the destroy, the case was missed");
    else note_case("queued_holdoff");

    pages = victim_pages(cc, 2048);
    begin
      bit [31:0] value;
      read_free(0, value);
      destroy(cc.comm, int'(value[8:0]) + pages, int'(value[22:16]));
    end
    report("during_holdoff", 1'b1);
    $display("DESTROY during_holdoff: retry taken %0d cycles before the destroy, holdoff %0d",
             written - retry_cycle, holdoff);
    idle(holdoff);
    check_victims(1);
    check_aborts_counted(cc.comm);
    env.sw[0].reg_write(REG_RETRY_HOLDOFF, HOLDOFF_DEFAULT);
    release_half(others, held);
    finish();
  endtask

  // destroy_under_stream

  // Twelve victims hold 192 pages while 32 contexts of four other communicators stream 1 KiB
  // chunks on both engines from ring 0. The victims post on ring 1, so the two posting
  // threads never share a ring tail.
  task under_stream();
    tb_comm_cfg cc;
    tb_comm_cfg streams[$];
    int count = errors.plusarg_int("streams", 32);
    start(2);
    victim_comm(56, 2, 0, 0, 16, cc, 32'h7FFF_FFFF, 1);
    for (int i = 0; i < 4; i++) begin
      tb_comm_cfg other;
      other_comm(100 + i, 0, 2, other);
      streams.push_back(other);
    end
    stream_stop = 1'b0;
    fork
      while (!stream_stop) begin
        refill(streams, count);
        repeat (16) @(posedge env.ctl.clk);
      end
    join_none
    idle(3000);
    post_victims(cc, 12, 16384);
    foreach (victims[i]) begin
      while (victims[i].src_watch.bursts == 0) @(posedge env.ctl.clk);
    end
    idle(2 * (cfg.read_latency + cfg.read_jitter));
    $display("DESTROY under_stream: the victims hold %0d pages, %0d streaming collectives live",
             victim_pages(cc, 16384), stream_live.size());

    // the streams hold at most two pages each, so this many free pages is the least a free of
    // every victim page shows
    destroy(cc.comm);
    begin
      bit [31:0] value;
      do
      read_free(0, value);
      while (int'(value[8:0]) < PAGES - 2 * count && tb_cycle - written < 20000);
      free_at = tb_cycle;
      $display(
          "DESTROY under_stream: FREE_COUNT at %0d pages or more %0d cycles after the DESTROY (information)",
          PAGES - 2 * count, free_at - written);
    end
    report("under_stream", 1'b0);
    idle(3000);
    stream_stop = 1'b1;
    check_victims(1);
    check_aborts_counted(cc.comm);
    finish();
  endtask

  task refill(tb_comm_cfg comms[$], int count);
    tb_tests_perf::prune(stream_live);
    while (stream_live.size() < count) begin
      tb_coll coll;
      env.start_coll(comms[stream_live.size()%comms.size()], OPC_ALLREDUCE, DT_FP32, OP_SUM, 8192,
                     1'b0, 0, 0, 1'b0, 0, coll);
      stream_live.push_back(coll);
    end
  endtask

  // destroy_during_commit_check

  // Communicator 80 has eight entries of its current generation in engine 0's pool when an
  // OK commit retires that generation. The destroy of sixteen victims follows as soon as the
  // commit's ring slot has been read, so the kills meet the commit's pool check.
  task during_commit_check();
    tb_comm_cfg cc;
    tb_comm_cfg busy;
    tb_packet stored[$];
    tb_expect commits[$];
    tb_port_watch slot;
    longint unsigned start_cycle;
    longint unsigned commit_entry;
    int unsigned stale_before;
    int unsigned admitted_before;
    start();
    victim_comm(57, 4096, 5, 0, 2, cc);
    busy = env.make_comm(80, 2);
    busy.quota = 64;
    env.create_comm(busy);
    env.allreduce(busy, 4096);
    post_victims(cc, 16, 8192);
    errors.wait_live(0, 16, 20000);
    foreach (victims[i]) begin
      while (victims[i].src_watch.bursts == 0) @(posedge env.ctl.clk);
    end

    errors.count(0, busy.comm, CNT_POOL_ADMIT, admitted_before);
    for (int i = 0; i < 8; i++) begin
      stored.push_back(errors.data_packet(1, busy.comm, busy.gen, 1000 + i, 1, 0, 1024, 1));
      env.transport.inject(stored[i], 0, 1 + 4 * i);
    end
    errors.wait_taken(stored, 5000);
    errors.wait_counter(0, busy.comm, CNT_POOL_ADMIT, admitted_before + 8, "with the pool free");
    errors.count(0, busy.comm, CNT_STALE_DROP, stale_before);
    idle(2 * (cfg.read_latency + cfg.read_jitter));

    // the commit on both members, and the destroy once engine 0 has read its slot
    busy.gen = (busy.gen + 1) % 256;
    slot = errors.monitor[0].watch(
        env.sw[0].ring_base[0] + longint'(env.sw[0].ring_tail[0]) * CMD_BYTES, CMD_BYTES);
    foreach (busy.engines[rank]) begin
      bit refused;
      tb_expect ex;
      env.sw[busy.engines[rank]].shadow(busy, rank, refused);
      env.sw[busy.engines[rank]].commit(busy.ring, busy.comm, busy.cq, busy.gen, ex);
      commits.push_back(ex);
    end
    start_cycle = tb_cycle;
    while (slot.first_response == 0 && tb_cycle - start_cycle < 20000) @(posedge env.ctl.clk);
    if (slot.first_response == 0) tb_report::fail("the commit was never fetched");
    destroy(cc.comm, PAGES, BLOCKS);
    report("during_commit_check", 1'b1);
    env.wait_expects(commits, 20000);
    commit_entry = env.mem[0].cpl_write_cycle.exists(commits[0].tag) ?
        env.mem[0].cpl_write_cycle[commits[0].tag] : 0;
    $display(
        "DESTROY during_commit_check: commit slot read at %0d, DESTROY at %0d, commit entry at %0d (information)",
        slot.first_response, written, commit_entry);
    if (commit_entry != 0 && commit_entry + 64 >= written) note_case("commit_check");
    errors.monitor[0].unwatch(slot);
    errors.wait_counter(0, busy.comm, CNT_STALE_DROP, stale_before + 8, "after the commit");
    check_victims(12);
    check_aborts_counted(cc.comm);
    env.allreduce(busy, 6000);
    finish();
  endtask

  // destroy_mid_load

  // Three victims of 64 pages each load 16 KiB chunks while the host memory hands out read
  // data a beat per burst in turn, so each burst lands slowly. The destroy comes when a victim
  // burst has its last four beats to go, and a collective that needs every page waits.
  task mid_load();
    tb_comm_cfg cc;
    tb_comm_cfg whole;
    tb_coll follower;
    longint unsigned start_cycle;
    bit [31:0] value;
    bit found = 1'b0;
    start();
    victim_comm(58, 2, 0, CHUNK_16K, 4, cc);
    whole = env.make_comm(71, 1);
    whole.chunk_code = CHUNK_16K;
    whole.window = 16;
    env.create_comm(whole);
    env.mem[0].rotate_reads = 1'b1;
    post_victims(cc, 3, 4 * 16384);
    follower = env.prepare_coll(whole, OPC_ALLREDUCE, DT_FP32, OP_SUM, 256 * 1024);
    env.post_member(whole, follower, 0);

    start_cycle = tb_cycle;
    while (!found && tb_cycle - start_cycle < 40000) begin
      for (int id = 0; id < 64 && !found; id++) begin
        for (int k = 0; k < env.mem[0].read_q[id].size(); k++) begin
          tb_axi_burst burst = env.mem[0].read_q[id][k];
          if (burst.beat == 0 || burst.len < 8 || burst.beat < burst.len - 3) continue;
          foreach (victims[v]) begin
            if (env.mem[0].burst_touches(burst, victims[v].src, victims[v].length)) found = 1'b1;
          end
        end
      end
      if (!found) @(posedge env.ctl.clk);
    end
    if (!found) begin
      tb_report::fail("no victim load was caught with its last beats landing");
      env.mem[0].rotate_reads = 1'b0;
      return;
    end
    if (first_read(follower.src[0], follower.length, 0) != 0)
      tb_report::fail("the follower started before the destroy, the case was missed");

    // every page back: FREE_COUNT full, or the follower of every page admitted
    destroy(cc.comm);
    while (free_at == 0 && tb_cycle - written < 20000) begin
      read_free(0, value);
      if (int'(value[8:0]) == PAGES && int'(value[22:16]) == BLOCKS) free_at = tb_cycle;
      else free_at = first_read(follower.src[0], follower.length, written);
    end
    report("mid_load", 1'b1);
    env.mem[0].rotate_reads = 1'b0;
    check_victims(1);
    check_aborts_counted(cc.comm);
    finish();
  endtask
  // destroy_slot_reuse_dead_load

  // Engine 0 holds 62 barriers of a communicator with a silent partner and a p = 1 collective
  // whose seven 16 KiB loads wait for held host reads, so they fill the load share of the
  // reorder buffer. The p = 1 victim's load queues behind them, and the destroy leaves its
  // context as the one free context of the engine. Short barriers of engines 0 and 1 then take
  // that context again and again while the dead load waits, which wraps an 8-bit tag of the
  // context after 255 admissions or fewer. A follower of the free pages comes last, and only
  // then do the held reads return. A dead load that came alive would read the victim's source
  // or write pages of a later owner.
  //
  // A design may keep the context from new admissions until its dead work is gone. The barriers
  // then make no progress, so the held loads are let go after 20,000 cycles without one and the
  // barriers follow them.
  task slot_reuse_dead_load();
    tb_comm_cfg held_comm;
    tb_comm_cfg slow_comm;
    tb_comm_cfg cc;
    tb_comm_cfg short_comm;
    tb_comm_cfg follow;
    tb_coll slow;
    tb_coll follower;
    tb_coll barriers[$];
    tb_raw_coll raw;
    tb_expect held[$];
    tb_expect list[$];
    erm_cmd_t cmds[$];
    bit [31:0] value;
    bit released = 1'b0;
    longint unsigned released_at = 0;
    int rounds = errors.plusarg_int("barriers", 304) / 8;
    int done_before = 0;
    int done_total = 0;
    int pages;
    int want;
    bit follower_live = 1'b0;
    start();
    held_comm = errors.peer_comm(64, 2, 0);
    env.create_comm(held_comm);
    slow_comm = env.make_comm(65, 1);
    slow_comm.chunk_code = CHUNK_16K;
    slow_comm.window = 7;
    env.create_comm(slow_comm);
    victim_comm(66, 1, 0, CHUNK_16K, 2, cc);
    short_comm = env.make_comm(67, 2);
    env.create_comm(short_comm);

    // 62 held barriers, the slow collective and the victim, taken in one fetch. Only the first
    // line of each slow chunk is held. Its burst keeps the whole load's reservation, while the
    // other bursts return and leave AXI read IDs for command fetch.
    align_ring(0);
    slow = env.prepare_coll(slow_comm, OPC_ALLREDUCE, DT_FP32, OP_SUM, 7 * 16384);
    for (int i = 0; i < 7; i++)
      env.mem[0].add_slow(slow.src[0] + longint'(i * 16384), LINE_BYTES, 10_000_000);
    raw = errors.prepare_raw(cc, 16384);
    for (int i = 0; i < CONTEXTS - 2; i++)
      cmds.push_back(env.sw[0].make_cmd(OPC_BARRIER, held_comm.comm, held_comm.cq));
    cmds.push_back(slow.cmds[0]);
    cmds.push_back(raw.cmd);
    errors.post_batch(0, 0, cmds, list);
    for (int i = 0; i < CONTEXTS - 2; i++) begin
      list[i].allowed = '{ST_ABORT_DESTROY};
      held.push_back(list[i]);
    end
    begin
      tb_expect ex = list[CONTEXTS-2];
      ex.rank = 0;
      slow.expects[0] = ex;
      slow.gen = ex.gen;
      slow.seq = ex.seq;
      erm_dpi_coll_set_key(slow.model, slow.comm, ex.gen, ex.seq);
      env.sb.add_coll(slow);
      ex.coll = slow;
      slow.posted++;
    end
    raw.ex = list[CONTEXTS-1];
    raw.ex.allowed = '{ST_ABORT_DESTROY};
    victims.push_back(raw);
    errors.wait_live(0, CONTEXTS, 40000);
    idle(4 * (cfg.read_latency + cfg.read_jitter));
    if (reads_between(slow.src[0], slow.length, 0, tb_cycle) == 0)
      tb_report::fail("the slow collective issued no load before the destroy");
    if (reads_between(raw.src, raw.length, 0, tb_cycle) != 0)
      tb_report::fail("the victim read its source before the destroy, the case was missed");
    else note_case("queued_load");

    pages = victim_pages(cc, 16384);
    read_free(0, value);
    destroy(cc.comm, int'(value[8:0]) + pages, int'(value[22:16]));
    report("slot_reuse_dead_load", 1'b1);
    check_victims(0);
    check_aborts_counted(cc.comm);

    // Barriers in rounds of eight, engine 1 first, so engine 0 finds each partner packet in its
    // pool and its context is free again within a few tens of cycles.
    for (int round = 0; round < rounds; round++) begin
      longint unsigned round_start = tb_cycle;
      tb_coll batch[$];
      for (int i = 0; i < 8; i++)
      batch.push_back(env.prepare_coll(short_comm, OPC_BARRIER, DT_FP32, OP_SUM, 0));
      foreach (batch[i]) env.post_member(short_comm, batch[i], 1);
      foreach (batch[i]) env.post_member(short_comm, batch[i], 0);
      foreach (batch[i]) begin
        while (!batch[i].expects[0].done || !batch[i].expects[1].done) begin
          if (!released && tb_cycle - round_start > 20000)
            release_slow(slow, released, released_at);
          if (tb_cycle - round_start > 200000) break;
          @(posedge env.ctl.clk);
        end
        if (!batch[i].expects[0].done) begin
          tb_report::fail($sformatf("barrier %0d of engine 0 not done", 8 * round + i));
          break;
        end
        done_total++;
      end
      foreach (batch[i]) barriers.push_back(batch[i]);
    end

    // the follower takes every free page and the one free context
    read_free(0, value);
    want = int'(value[8:0]);
    if (want > 32) want = 32;
    follow = env.make_comm(68, 1);
    follow.window = want;
    post_follower(follow, want, follower);
    if (!released) begin
      longint unsigned posted = tb_cycle;
      while (!follower_live && tb_cycle - posted < 5000) begin
        env.sw[0].reg_read(REG_STATUS, value);
        follower_live = int'(value[14:8]) == CONTEXTS;
      end
      idle(2 * (cfg.read_latency + cfg.read_jitter));
      release_slow(slow, released, released_at);
    end
    foreach (barriers[i]) if (barriers[i].expects[0].done_cycle < released_at) done_before++;
    $display(
        "DESTROY slot_reuse_dead_load: %0d of %0d barriers of engine 0 done while the dead load waited, follower of %0d pages %s, held loads let go %0d cycles after the destroy (information)",
        done_before, done_total, want, follower_live ? "live before them" : "not live before them",
        released_at - written);

    env.wait_expects(slow.expects, 100000);
    env.wait_expects(follower.expects, 100000);
    if (reads_between(raw.src, raw.length, effective + 1, tb_cycle) != 0)
      tb_report::fail("the victim's dead load read its source after the destroy");
    if (raw.dst_watch.last_request > effective)
      tb_report::fail("the victim wrote its destination after the destroy");

    env.sw[0].destroy(held_comm.comm);
    env.wait_expects(held, 20000);
    finish();
  endtask

  task release_slow(tb_coll slow, output bit released, output longint unsigned released_at);
    env.mem[0].end_slow(slow.src[0], slow.length);
    released = 1'b1;
    released_at = tb_cycle;
  endtask

  // destroy_mid_alloc

  // One collective that reserves every page is the only work of engine 0: rank 0 of two with a
  // silent partner, 16 KiB chunks, W = 16 and 128 KiB, so min(W, 2n) = 16 buffers of 16 pages.
  // Each run gets a new communicator and is destroyed a set number of cycles after SQ_HEAD shows
  // it admitted, while its pages are being mapped. We time from SQ_HEAD and not from the slot
  // read, because a destroy between the read and the admission is legal and leaves the command
  // to complete with INVALID_COMM.
  task mid_alloc();
    int delays[$] = '{5, 20, 60, 150, 250};
    int length = 128 * 1024;
    int in_alloc = 0;
    string figures[$];
    start();
    foreach (delays[i]) begin
      tb_comm_cfg cc;
      tb_raw_coll raw;
      tb_port_watch slot;
      erm_cmd_t cmds[$];
      tb_expect list[$];
      bit [31:0] head;
      bit [15:0] head_reg;
      longint unsigned fetched;
      longint unsigned admitted = 0;
      longint unsigned first_load;
      longint unsigned from;
      longint unsigned entry;
      longint unsigned start_cycle;
      string where;
      int pages;

      victims.delete();
      victim_comm(60 + i, 2, 0, CHUNK_16K, 16, cc);
      pages = reserved_pages(cc, length);
      if (pages != PAGES) begin
        tb_report::fail($sformatf(
                        "testbench: the collective reserves %0d pages, not %0d", pages, PAGES));
        return;
      end
      raw = errors.prepare_raw(cc, length);
      slot = errors.monitor[0].watch(
          env.sw[0].ring_base[cc.ring] + longint'(env.sw[0].ring_tail[cc.ring]) * CMD_BYTES,
          CMD_BYTES
      );
      head_reg = REG_SQ_BASE + 16'(cc.ring) * RING_STRIDE + SQ_HEAD;
      env.sw[0].reg_write(REG_COMM_ID, 32'(cc.comm));
      cmds.push_back(raw.cmd);
      errors.post_batch(0, cc.ring, cmds, list);
      raw.ex = list[0];
      raw.ex.allowed = '{ST_ABORT_DESTROY};
      victims.push_back(raw);

      // SQ_HEAD past the slot, then the delay
      start_cycle = tb_cycle;
      while (admitted == 0 && tb_cycle - start_cycle < 20000) begin
        env.sw[0].reg_read(head_reg, head);
        if (int'(head[15:0]) == raw.ex.sq_head) admitted = tb_cycle;
      end
      fetched = slot.first_response;
      errors.monitor[0].unwatch(slot);
      if (admitted == 0) begin
        tb_report::fail($sformatf("mid_alloc run %0d: the command was never taken", i));
        return;
      end
      // the write is accepted a cycle after it starts
      while (tb_cycle + 1 < admitted + longint'(delays[i])) @(posedge env.ctl.clk);
      destroy_command(cc.comm);
      while (free_at == 0 && tb_cycle - written < 20000) begin
        bit [31:0] value;
        read_free(0, value);
        if (int'(value[8:0]) == PAGES && int'(value[22:16]) == BLOCKS) free_at = tb_cycle;
      end
      first_load = first_read(raw.src, length, 0);

      report($sformatf("mid_alloc %0d", written - admitted), 1'b1);
      check_victims(1);
      check_aborts_counted(cc.comm);
      errors.wait_idle(0, 5000, 5000);

      // figures of the run, counted as report counts them
      from = written;
      if (raw.src_watch.last_response > from) from = raw.src_watch.last_response;
      entry = env.mem[0].cpl_write_cycle.exists(raw.ex.tag) ?
          env.mem[0].cpl_write_cycle[raw.ex.tag] : 0;
      if (first_load == 0 || first_load > written) begin
        where = "before its first source read";
        in_alloc++;
      end else begin
        where = $sformatf("%0d cycles after its first source read", written - first_load);
      end
      figures.push_back($sformatf(
                        "DESTROY mid_alloc: DESTROY %0d cycles after SQ_HEAD showed the admission (%0d after the slot read), %s, abort entry %0d and FREE_COUNT full %0d cycles after the later of the DESTROY and the last AXI response",
                        written - admitted,
                        written - fetched,
                        where,
                        entry > from ? entry - from : 0,
                        free_at > from ? free_at - from : 0
                        ));
    end

    foreach (figures[i]) $display("%s", figures[i]);
    if (in_alloc < 3)
      tb_report::fail($sformatf(
                      "only %0d destroys came before their collective's first source read, the case needs 3",
                      in_alloc
                      ));
    finish();
  endtask

  // DESTROY with COMM_ID already written, timed from the cycle the write is accepted
  task destroy_command(int comm);
    bit [31:0] status;
    env.sw[0].reg_write(REG_COMM_CMD, 32'(COMM_CMD_DESTROY));
    written = env.axil[0].accepted_at;
    env.sw[0].wait_comm_idle(status);
    effective = tb_cycle;
    erm_dpi_destroy(env.sw[0].model, comm);
    free_at = 0;
  endtask

  // destroy_behind_posts

  // Twelve halving-doubling collectives of two-rank communicators of engines 0 and 1 run two
  // 2 KiB chunks each, so each sends two early step-0 sends of 1 KiB from host memory as soon
  // as it starts, and every read of their sources takes +source_delay cycles more. The first
  // eight of those 24 host sends fill the packet builder's host queue with their payload reads
  // out, and the other 16 wait on the match pipeline's host path or in the sequencer. Their 24
  // loads and the eight payload reads hold all 32 read IDs. Victim A at rank 0 of two runs one
  // halving-doubling chunk and comes next in the same fetch, so its early send queues behind
  // all 24 and its source is never read. A barrier of another communicator comes last, and its
  // send, which needs no payload, must leave past the full host path. TX and the host accept
  // all the time. Sources start on a 4 KiB boundary, so each read is one AXI burst.
  task behind_posts();
    localparam int unsigned HOST_QUEUE = 8;
    localparam int unsigned READ_IDS = 32;
    tb_comm_cfg cc;
    tb_comm_cfg barrier_cc;
    tb_comm_cfg others[$];
    tb_coll held[$];
    tb_raw_coll raw;
    longint unsigned first_other = 0;
    longint unsigned barrier_sent = 0;
    int count = errors.plusarg_int("senders", 12);
    int extra = errors.plusarg_int("source_delay", 1100);
    int settle = errors.plusarg_int("settle", 150);
    int block = 2048;
    int length = 4096;
    int early = 2 * count;
    int unsent = 0;
    int payload_reads = 0;
    int loads_out = 0;
    int expect_payload_reads;
    int pages;
    bit [31:0] value;
    start();
    victim_comm(59, 2, 0, CHUNK_4K, 2, cc, 0);
    for (int i = 0; i <= count; i++) begin
      tb_comm_cfg other = env.make_comm(10 + i, 2);
      other.chunk_code = CHUNK_2K;
      other.window = 2;
      other.hd_threshold = 0;
      env.create_comm(other, 1'b0);
      if (i < count) others.push_back(other);
      else barrier_cc = other;
    end
    env.wait_all(40000);

    align_ring(0);
    post_batch_behind(others, count, 2 * block, extra, cc, 1, length, held, 1'b1, barrier_cc);
    raw = victims[0];
    errors.wait_live(0, count + 2, 40000);
    idle(settle);

    // Rank 0 gives up the upper half of each chunk, so the early sends read the second 1 KiB
    // of each 2 KiB block and the loads the first.
    foreach (held[i]) begin
      for (int chunk = 0; chunk < 2; chunk++) begin
        longint unsigned base = held[i].src[0] + longint'(chunk * block);
        if (!sent_data(0, held[i].comm, held[i].gen, held[i].seq, STEP_DOUBLING_BASE, chunk))
          unsent++;
        if (reads_pending(base + longint'(block / 2), block / 2) != 0) payload_reads++;
        if (reads_pending(base, block / 2) != 0) loads_out++;
      end
    end
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src == 0 && pkt.hdr.pkt_type == PKT_DATA && int'(pkt.hdr.comm) == barrier_cc.comm) begin
        barrier_sent = pkt.sent_cycle;
        break;
      end
    end
    expect_payload_reads = early < HOST_QUEUE ? early : HOST_QUEUE;
    $display(
        "DESTROY behind_posts: A's source read %0d times, %0d of %0d early sends of other communicators unsent, %0d with payload reads out, %0d loads out, barrier sent %0d cycles before the check",
        reads_between(raw.src, length, 0, tb_cycle), unsent, early, payload_reads, loads_out,
        barrier_sent != 0 ? tb_cycle - barrier_sent : 0);

    // the case: A queued behind every other early send, none of them sent
    if (data_sent_by(raw, tb_cycle) != 0)
      tb_report::fail("A sent data before the destroy, the case was missed");
    else if (reads_between(raw.src, length, 0, tb_cycle) != 0)
      tb_report::fail("A's source was read before the destroy, the case was missed");
    else if (unsent < early || payload_reads != expect_payload_reads || loads_out < early ||
             payload_reads + loads_out != READ_IDS)
      tb_report::fail($sformatf(
                      "the other sends were not all waiting for their payload (%0d unsent, %0d payload reads and %0d loads out, expected %0d, %0d and %0d), the case was missed",
                      unsent, payload_reads, loads_out, early, expect_payload_reads, early));
    else note_case("queued_send");

    // a local send goes past the full host path
    if (barrier_sent == 0)
      tb_report::fail("the barrier sent nothing while the host path was full");

    pages = victim_pages(cc, length);
    read_free(0, value);
    destroy(cc.comm, int'(value[8:0]) + pages, int'(value[22:16]));
    report("behind_posts", 1'b1);
    check_victims(1);
    check_aborts_counted(cc.comm);
    release_half(others, held);
    env.post_member(barrier_cc, barrier, 1);
    finish();
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src != 0 || pkt.hdr.pkt_type != PKT_DATA) continue;
      if (int'(pkt.hdr.comm) == cc.comm || int'(pkt.hdr.comm) == barrier_cc.comm) continue;
      first_other = pkt.sent_cycle;
      break;
    end
    $display(
        "DESTROY behind_posts: first data packet of another host-sourced communicator %0d cycles after the DESTROY",
        first_other > written ? first_other - written : 0);
    if (first_other < written + BOUND)
      tb_report::fail(
          "another communicator sent data within the bound after the destroy, the case was missed");
  endtask
endclass
