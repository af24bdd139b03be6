// Directed tests of the design review's cases
class tb_tests_review;
  tb_env env;
  tb_cfg cfg;

  localparam bit [31:0] WATCHDOG_DEFAULT = 32'h0010_0000;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "retry_first_step",
        "small_many",
        "hd_fold_p5",
        "hd_fold_p9",
        "hd_fold_p17",
        "retry_cross_post",
        "skew_start",
        "claim_starvation",
        "order_violation",
        "commit_skew",
        "destroy_mid_packet",
        "abort_in_flight",
        "early_abort",
        "stale_flood",
        "retry_flood",
        "source_reuse",
        "late_create",
        "commit_during_drain",
        "mutual_abort",
        "linked_order",
        "mismatch",
        "duplicate",
        "wrr_shares"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_review tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "retry_first_step": retry_first_step();
      "small_many": small_many();
      "hd_fold_p5": hd_fold_engines();
      "hd_fold_p9": hd_fold_peer(9);
      "hd_fold_p17": hd_fold_peer(17);
      "retry_cross_post": retry_cross_post();
      "skew_start": skew_start();
      "claim_starvation": claim_starvation();
      "order_violation": order_violation();
      "commit_skew": commit_skew();
      "destroy_mid_packet": destroy_mid_packet();
      "abort_in_flight": abort_in_flight();
      "early_abort": early_abort();
      "stale_flood": stale_flood();
      "retry_flood": retry_flood();
      "source_reuse": source_reuse();
      "late_create": late_create();
      "commit_during_drain": commit_during_drain();
      "mutual_abort": mutual_abort();
      "linked_order": linked_order();
      "mismatch": mismatch();
      "duplicate": duplicate();
      "wrr_shares": wrr_shares();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  // common steps

  task start(int rings = 1, int ring_log2 = 6, int cq_log2 = 8);
    env.reset();
    env.bring_up(rings, ring_log2, cq_log2);
    env.transport.tx_log.delete();
    env.transport.log_tx = 1'b1;
  endtask

  task idle(int unsigned cycles);
    repeat (cycles) @(posedge env.ctl.clk);
  endtask

  task count(int e, int comm, cnt_idx_e index, output int unsigned value);
    bit [31:0] bits;
    env.sw[e].read_counter(comm, index, bits);
    value = bits;
  endtask

  task set_all(bit [15:0] addr, bit [31:0] value);
    for (int e = 0; e < env.n; e++) env.sw[e].reg_write(addr, value);
  endtask

  function bit need_engines(int engines);
    if (env.n >= engines) return 1'b1;
    tb_report::fail($sformatf("test needs +engines=%0d", engines));
    return 1'b0;
  endfunction

  static function bit same_coll(erm_hdr_t hdr, tb_coll coll);
    return int'(hdr.comm) == coll.comm && int'(hdr.gen) == coll.gen && int'(hdr.seq) == coll.seq;
  endfunction

  // a communicator of engine 0 alone, the peer model playing every other rank
  function tb_comm_cfg peer_comm(int comm, int nranks, int rank);
    tb_comm_cfg cc = new();
    cc.comm = comm;
    cc.nranks = nranks;
    cc.peer_rank = rank;
    cc.engines.push_back(0);
    return cc;
  endfunction

  // two ranks on the given engines
  function tb_comm_cfg pair_comm(int comm, int first, int second);
    tb_comm_cfg cc = new();
    cc.comm   = comm;
    cc.nranks = 2;
    cc.engines.push_back(first);
    cc.engines.push_back(second);
    return cc;
  endfunction

  task create_member(tb_comm_cfg cc, int rank, output tb_expect ex);
    bit refused;
    int e = cc.engines[rank];
    env.sw[e].shadow(cc, rank, refused);
    env.sw[e].commit(cc.ring, cc.comm, cc.cq, cc.gen, ex);
  endtask

  // shadow and commit to a new generation on every member
  task commit_all(tb_comm_cfg cc, int new_gen, output tb_expect list[$]);
    list.delete();
    for (int member = 0; member < cc.engines.size(); member++) begin
      bit refused;
      tb_expect ex;
      int e = cc.engines[member];
      env.sw[e].shadow(cc, cc.peer_rank >= 0 ? cc.peer_rank : member, refused);
      env.sw[e].commit(cc.ring, cc.comm, cc.cq, new_gen, ex);
      list.push_back(ex);
    end
  endtask

  // one collective of engine 0 against the peer model
  task peer_coll(tb_comm_cfg cc, int length, int unsigned limit = 100000);
    tb_coll coll;
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length, 1'b0, 0, 0, 1'b0, 0, coll);
    env.peer.setup(coll.model, cc.peer_rank, 0);
    env.wait_expects('{coll.expects[cc.peer_rank]}, limit);
    if (env.peer.missing_sends() != 0)
      tb_report::fail($sformatf(
                      "comm %0d: %0d sends of rank %0d never seen",
                      cc.comm,
                      env.peer.missing_sends(),
                      cc.peer_rank
                      ));
  endtask

  // packets

  function tb_packet header_packet(int src, pkt_type_e kind, int comm, int gen, int seq,
                                   int step = 1, int chunk = 0, int src_rank = 1, int reason = 0);
    tb_packet pkt = new();
    erm_hdr_t hdr = '0;
    hdr.pkt_type = kind;
    hdr.comm = comm_id_t'(comm);
    hdr.gen = gen_t'(gen);
    hdr.seq = seq_t'(seq);
    hdr.step = step_t'(step);
    hdr.chunk = chunk_t'(chunk);
    hdr.src_rank = rank_t'(src_rank);
    hdr.reason = 8'(reason);
    if (kind == PKT_DATA) begin
      hdr.dtype = DT_FP32;
      hdr.op = OP_SUM;
    end
    pkt.src = src;
    pkt.set_header(hdr);
    return pkt;
  endfunction

  static function void retag(tb_packet pkt, erm_hdr_t hdr);
    pkt.hdr = hdr;
    pkt.data[0][HDR_W-1:0] = hdr;
  endfunction

  // the peer model's packet into the engine for one step and chunk
  function tb_packet peer_packet(int step, int chunk);
    longint unsigned key = tb_peer::step_key(step, chunk);
    if (!env.peer.in_index.exists(key)) begin
      tb_report::fail($sformatf(
                      "testbench: the peer sends nothing at step %0d chunk %0d", step, chunk));
      return null;
    end
    return env.peer.make_packet(env.peer.in_index[key], 1'b0);
  endfunction

  function bit engine_sent(int step, int chunk);
    for (int i = 0; i < env.peer.count; i++) begin
      if (env.peer.outgoing[i] != 0 && int'(env.peer.hdr[i].step) == step &&
          int'(env.peer.hdr[i].chunk) == chunk)
        return env.peer.seen[i] != 0;
    end
    return 1'b0;
  endfunction

  task wait_sent(int step, int chunk, int unsigned limit);
    longint unsigned start_cycle = tb_cycle;
    forever begin
      if (engine_sent(step, chunk)) return;
      if (tb_cycle - start_cycle > limit) begin
        tb_report::fail($sformatf(
                        "engine sent no step %0d chunk %0d within %0d cycles", step, chunk, limit));
        return;
      end
      @(posedge env.ctl.clk);
    end
  endtask

  task wait_delivered(tb_packet pkt, int unsigned limit);
    longint unsigned start_cycle = tb_cycle;
    while (pkt.delivered_cycle == 0) begin
      if (tb_cycle - start_cycle > limit) begin
        tb_report::fail($sformatf(
                        "packet not taken within %0d cycles: %s", limit, hdr_string(pkt.hdr)));
        return;
      end
      @(posedge env.ctl.clk);
    end
  endtask

  // data packets of a collective from one engine to another that have been taken on RX
  function int delivered_data(tb_coll coll, int src, int dst);
    int total = 0;
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src != src || pkt.dst != dst || pkt.delivered_cycle == 0) continue;
      if (pkt.hdr.pkt_type == PKT_DATA && same_coll(pkt.hdr, coll)) total++;
    end
    return total;
  endfunction

  // ordering checks

  // Each retry an engine sent for a pair left ahead of its own data of that pair. Early
  // step-0 pairs are left out, because their data leaves before the pair is posted.
  function void check_stamp(tb_coll coll, int rank);
    int e = coll.engines[rank];
    int entries = erm_dpi_coll_plan(coll.model, rank);
    int hd_chunks = erm_dpi_coll_info(coll.model, INFO_HD_CHUNKS);
    int our_chunk[longint unsigned];
    int their_pair[longint unsigned];
    bit sent[longint unsigned];
    for (int i = 0; i < entries; i++) begin
      bit [143:0] bits;
      erm_hdr_t hdr;
      int outgoing, peer, slot, pair;
      erm_dpi_plan_pkt(coll.model, i, bits, outgoing, peer, slot, pair);
      hdr = bits;
      if (outgoing != 0) our_chunk[tb_peer::step_key(int'(hdr.step), pair)] = int'(hdr.chunk);
      else their_pair[tb_peer::step_key(int'(hdr.step), int'(hdr.chunk))] = pair;
    end
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      longint unsigned key;
      int step;
      if (pkt.src != e || !same_coll(pkt.hdr, coll)) continue;
      step = int'(pkt.hdr.step);
      key  = tb_peer::step_key(step, int'(pkt.hdr.chunk));
      if (pkt.hdr.pkt_type == PKT_DATA && !pkt.hdr.flags[HDR_FLAG_RESEND]) sent[key] = 1'b1;
      if (pkt.hdr.pkt_type != PKT_RETRY || !their_pair.exists(key)) continue;
      if (tb_cov::early_pair(coll.nranks, hd_chunks, rank, step, int'(pkt.hdr.chunk)))
        continue;
      // rank 2i + 1 of a fold pairs its post-fold receive with its fold send
      if (step == STEP_POSTFOLD && !our_chunk.exists(tb_peer::step_key(step, their_pair[key])))
        step = STEP_FOLD;
      key = tb_peer::step_key(step, their_pair[key]);
      if (our_chunk.exists(key) && sent.exists(tb_peer::step_key(step, our_chunk[key]))) begin
        string text = hdr_string(pkt.hdr);
        tb_report::fail($sformatf(
                        "engine %0d sent a retry after its own data of the pair: %s", e, text));
      end
    end
  endfunction

  // Every retry a rank received got exactly one resend of the named packet.
  function void check_resends(tb_coll coll, int rank);
    int e = coll.engines[rank];
    int retries[longint unsigned];
    int resends[longint unsigned];
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      longint unsigned key = tb_peer::step_key(int'(pkt.hdr.step), int'(pkt.hdr.chunk));
      if (!same_coll(pkt.hdr, coll)) continue;
      if (pkt.hdr.pkt_type == PKT_RETRY && pkt.dst == e) begin
        if (!retries.exists(key)) retries[key] = 0;
        retries[key]++;
      end
      if (pkt.src == e && pkt.hdr.pkt_type == PKT_DATA && pkt.hdr.flags[HDR_FLAG_RESEND]) begin
        if (!resends.exists(key)) resends[key] = 0;
        resends[key]++;
      end
    end
    foreach (retries[key]) begin
      int resent = resends.exists(key) ? resends[key] : 0;
      if (resent != retries[key])
        tb_report::fail($sformatf(
                        "engine %0d: %0d resends of step %0d chunk %0d after %0d retries",
                        e,
                        resent,
                        key >> 32,
                        key[31:0],
                        retries[key]
                        ));
    end
    foreach (resends[key]) begin
      if (!retries.exists(key))
        tb_report::fail(
            $sformatf(
            "engine %0d resent step %0d chunk %0d without a retry", e, key >> 32, key[31:0]));
    end
  endfunction

  // The completion is written after every send of the rank has left, and no read of the
  // source follows it.
  function void check_release(tb_coll coll, int rank);
    int e = coll.engines[rank];
    tb_expect ex = coll.expects[rank];
    longint unsigned written;
    longint unsigned first_line;
    if (ex == null || !ex.done || ex.seen.status != ST_OK) return;
    if (!env.mem[e].cpl_write_cycle.exists(ex.tag)) return;
    written = env.mem[e].cpl_write_cycle[ex.tag];
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src != e || pkt.hdr.pkt_type != PKT_DATA || !same_coll(pkt.hdr, coll)) continue;
      if (pkt.last_tx_cycle > written)
        tb_report::fail($sformatf(
                        "engine %0d: step %0d chunk %0d left %0d cycles after the completion write",
                        e,
                        pkt.hdr.step,
                        pkt.hdr.chunk,
                        pkt.last_tx_cycle - written
                        ));
    end
    if (coll.length == 0) return;
    first_line = {coll.src[rank][63:7], 7'd0};
    foreach (env.mem[e].read_log_addr[i]) begin
      longint unsigned addr = env.mem[e].read_log_addr[i];
      if (addr >= first_line && addr < coll.src[rank] + coll.length &&
          env.mem[e].read_log_cycle[i] > written)
        tb_report::fail($sformatf(
                        "engine %0d read its source at %0h %0d cycles after the completion write",
                        e,
                        addr,
                        env.mem[e].read_log_cycle[i] - written
                        ));
    end
  endfunction

  // No packet leaves any engine for the given number of cycles.
  task expect_quiet(int unsigned cycles, string after);
    int unsigned prior;
    idle(500);
    prior = env.transport.packets_sent;
    idle(cycles);
    if (env.transport.packets_sent != prior)
      tb_report::fail($sformatf(
                      "%0d packets still sent %0d cycles after %s",
                      env.transport.packets_sent - prior,
                      cycles + 500,
                      after
                      ));
  endtask

  // nothing left behind

  // Every scratch page of both engines is free: halving-doubling reserves all 16 buffers of
  // 16 KiB, which is every page, for a vector of two chunks.
  task scratch_probe(int comm, int first, int second);
    tb_comm_cfg cc = pair_comm(comm, first, second);
    cc.chunk_code = 4;
    cc.window = 16;
    cc.hd_threshold = 0;
    env.create_comm(cc);
    env.allreduce(cc, 2 * 16384, 60000);
  endtask

  // The whole pool of engine late is free: four 16 KiB chunks from engine early, 64 blocks
  // in all, are stored there and none is refused.
  task pool_probe(int comm, int early, int late);
    tb_comm_cfg cc = pair_comm(comm, early, late);
    tb_coll coll;
    int unsigned admitted;
    int unsigned full_before;
    int unsigned full_after;
    longint unsigned start_cycle;
    cc.chunk_code = 4;
    cc.window = 8;
    cc.quota = 64;
    env.create_comm(cc);
    count(late, comm, CNT_POOL_FULL, full_before);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4 * 16384);
    env.post_member(cc, coll, 0);
    start_cycle = tb_cycle;
    while (tb_cycle - start_cycle < 20000) begin
      if (delivered_data(coll, early, late) == 4) break;
      @(posedge env.ctl.clk);
    end
    idle(100);
    count(late, comm, CNT_POOL_ADMIT, admitted);
    count(late, comm, CNT_POOL_FULL, full_after);
    env.post_member(cc, coll, 1);
    env.wait_expects(coll.expects, 40000);
    if (admitted != 4 || full_after != full_before)
      tb_report::fail($sformatf(
                      "engine %0d pool not free: %0d of 4 chunks of 16 KiB stored, %0d refused",
                      late,
                      admitted,
                      full_after - full_before
                      ));
  endtask

  task check_returned(int comm, int first, int second);
    scratch_probe(comm, first, second);
    fork
      pool_probe(comm + 1, first, second);
      pool_probe(comm + 2, second, first);
    join
  endtask

  // retries on the first step

  task retry_first_step();
    tb_comm_cfg cc;
    tb_comm_cfg wide_chunks;
    start();
    set_all(REG_RETRY_HOLDOFF, 2000);
    cc = env.make_comm(1, 2);
    cc.chunk_code = 2;
    cc.quota = 0;
    env.create_comm(cc);
    wide_chunks = env.make_comm(2, 2);
    wide_chunks.chunk_code = 4;
    wide_chunks.window = 16;
    wide_chunks.quota = 0;
    env.create_comm(wide_chunks);
    late_partner(cc, 0, 4096);
    late_partner(cc, 1, 4096);
    late_partner(wide_chunks, 0, 128);
  endtask

  // The late rank refuses the early rank's only chunk. The early rank combines the late
  // rank's chunk before its resend leaves, and the resend must still carry its input.
  task late_partner(tb_comm_cfg cc, int early, int length);
    tb_coll coll;
    int late = 1 - early;
    int early_engine = cc.engines[early];
    int late_engine = cc.engines[late];
    int unsigned sent_before, received_before, sent_after, received_after;
    longint unsigned partner_in = 0;
    longint unsigned resend_out = 0;
    count(late_engine, cc.comm, CNT_RETRY_SENT, sent_before);
    count(early_engine, cc.comm, CNT_RETRY_RCVD, received_before);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
    env.post_member(cc, coll, early);
    idle(1200);
    env.post_member(cc, coll, late);
    env.wait_expects(coll.expects, 40000);
    count(late_engine, cc.comm, CNT_RETRY_SENT, sent_after);
    count(early_engine, cc.comm, CNT_RETRY_RCVD, received_after);
    if (sent_after - sent_before != 1 || received_after - received_before != 1)
      tb_report::fail($sformatf(
                      "comm %0d: %0d retries sent and %0d received, expected 1",
                      cc.comm,
                      sent_after - sent_before,
                      received_after - received_before
                      ));

    // the partner's chunk was in before the resend left
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.hdr.pkt_type != PKT_DATA || !same_coll(pkt.hdr, coll)) continue;
      if (pkt.src == late_engine) partner_in = pkt.delivered_cycle;
      if (pkt.src == early_engine && pkt.hdr.flags[HDR_FLAG_RESEND]) resend_out = pkt.sent_cycle;
    end
    if (resend_out == 0 || partner_in == 0 || partner_in > resend_out)
      tb_report::fail($sformatf(
                      "comm %0d: partner chunk in at %0d, resend out at %0d, the case was missed",
                      cc.comm,
                      partner_in,
                      resend_out
                      ));
    check_stamp(coll, late);
    check_resends(coll, early);
    for (int rank = 0; rank < 2; rank++) check_release(coll, rank);
  endtask

  // 64 collectives of 128 bytes on 16 KiB chunks all hold a context and pages at once.
  task small_many();
    tb_comm_cfg cc;
    tb_coll colls[$];
    bit [31:0] status;
    int live = 0;
    start(1, 7, 8);
    cc = env.make_comm(2, 2);
    cc.chunk_code = 4;
    cc.window = 16;
    cc.quota = 64;
    env.create_comm(cc);
    for (int i = 0; i < 64; i++) begin
      tb_coll coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 128);
      env.post_member(cc, coll, 0);
      colls.push_back(coll);
    end
    for (int i = 0; i < 100 && live < 64; i++) begin
      idle(100);
      env.sw[0].reg_read(REG_STATUS, status);
      live = int'(status[14:8]);
    end
    if (live != 64)
      tb_report::fail($sformatf("%0d of 64 collectives live on rank 0 before rank 1 posts", live));
    foreach (colls[i]) env.post_member(cc, colls[i], 1);
    env.wait_all(100000);
  endtask

  // halving-doubling with a fold

  task hd_fold_engines();
    tb_comm_cfg cc;
    if (!need_engines(5)) return;
    start();
    cc = env.make_comm(1, 5);
    cc.hd_threshold = 0;
    cc.window = 4;
    cc.chunk_code = 1;
    env.create_comm(cc);
    env.allreduce(cc, 9 * 2048 + 136, 100000, DT_FP64, OP_SUM, 1'b0, 5, 0);

    // ranks moved across the engines, three segments and a trailing chunk
    cc = env.make_comm(2, 5, 2);
    cc.hd_threshold = 0;
    cc.window = 8;
    env.create_comm(cc);
    env.allreduce(cc, 12 * 1024 + 100, 100000);
  endtask

  // the even and odd fold ranks and the last survivor, against the peer model
  task hd_fold_peer(int nranks);
    int ranks[3] = '{0, 1, nranks - 1};
    int pow2 = nranks >= 16 ? 16 : 8;
    start();
    env.sb.check_packets = 1'b0;
    foreach (ranks[i]) begin
      tb_comm_cfg cc = peer_comm(10 + i, nranks, ranks[i]);
      cc.hd_threshold = 0;
      cc.window = pow2;
      env.create_comm(cc);
      peer_coll(cc, (pow2 + 3) * 1024 + 100);
    end
  endtask

  // arrival and post of one pair

  task retry_cross_post();
    tb_comm_cfg pair;
    tb_comm_cfg quad;
    cfg.read_jitter = 0;
    start();
    env.sw[0].reg_write(REG_RETRY_HOLDOFF, 16);
    env.sb.check_packets = 1'b0;
    env.peer.resend_delay = 0;
    env.peer.hold_until = '1;
    env.mem[0].log_reads = 1'b1;
    pair = peer_comm(12, 2, 1);
    pair.quota = 0;
    env.create_comm(pair);
    quad = peer_comm(13, 4, 0);
    quad.quota = 0;
    env.create_comm(quad);
    cross_sweep(pair, 1);
    cross_sweep(quad, 2);
    env.peer.hold_until = 0;
  endtask

  // Search the arrival time at which the partner's chunk stops being refused, which is where
  // our post of the pair decides, then try every cycle around it.
  task cross_sweep(tb_comm_cfg cc, int step);
    int low = 0;
    int high = 4 * int'(cfg.read_latency + cfg.read_jitter) + 400;
    int refused = 0;
    int taken = 0;
    bit retried;
    cross_once(cc, step, high, retried);
    if (retried) begin
      tb_report::fail($sformatf("p=%0d: chunk %0d cycles late still refused", cc.nranks, high));
      return;
    end
    cross_once(cc, step, low, retried);
    if (!retried) begin
      tb_report::fail($sformatf("p=%0d: chunk ahead of the post was not refused", cc.nranks));
      return;
    end
    while (high - low > 1) begin
      int middle = (low + high) / 2;
      cross_once(cc, step, middle, retried);
      if (retried) low = middle;
      else high = middle;
    end
    for (int offset = high - 3; offset <= high + 3; offset++) begin
      cross_once(cc, step, offset, retried);
      if (retried) refused++;
      else taken++;
    end
    $display("CROSS p=%0d step %0d: boundary at %0d, %0d refused and %0d taken within 3 cycles",
             cc.nranks, step, high, refused, taken);
    if (refused == 0 || taken == 0)
      tb_report::fail($sformatf("p=%0d: no arrival on both sides of the post", cc.nranks));
  endtask

  // The partner's chunk of the step lands offset cycles after the post, or for a later step
  // after our data of the step before reached the peer.
  task cross_once(tb_comm_cfg cc, int step, int offset, output bit retried);
    tb_coll coll;
    tb_packet target;
    int unsigned retries_before = env.peer.retries_seen;
    int rank = cc.peer_rank;
    longint unsigned own_header = 0;
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 512);
    env.post_member(cc, coll, 0);
    env.peer.setup(coll.model, rank, 0);
    if (step > 1) begin
      wait_sent(step - 1, 0, 20000);
      env.transport.inject(peer_packet(step - 1, 0), 0, 1);
    end
    target = peer_packet(step, 0);
    env.transport.inject(target, 0, offset);
    env.wait_expects('{coll.expects[rank]}, 40000);
    retried = env.peer.retries_seen != retries_before;
    check_stamp(coll, rank);
    check_release(coll, rank);
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src != 0 || pkt.hdr.pkt_type != PKT_DATA || !same_coll(pkt.hdr, coll)) continue;
      if (int'(pkt.hdr.step) == step && !pkt.hdr.flags[HDR_FLAG_RESEND])
        own_header = pkt.sent_cycle;
    end
    $display("CROSS p=%0d step %0d offset %0d: partner header in %0d cycles from ours out, %s",
             cc.nranks, step, offset, longint'(target.header_cycle) - longint'(own_header),
             retried ? "refused" : "taken");
  endtask

  // skewed starts

  task skew_start();
    start();
    env.sb.check_packets = 1'b0;
    skew_case(20, 3, 1'b0, '{0}, 2 * 4096);
    skew_case(21, 2, 1'b0, '{1}, 2 * 4096);
    skew_case(22, 4, 1'b1, '{1}, 4 * 4096);
    skew_case(23, 5, 1'b1, '{0, 1}, 4 * 4096);
  endtask

  // Rank 0 is the engine. The peer sends every chunk of the early steps 1,200 cycles before
  // the engine's doorbell, so they wait in the pool while the engine loads its own operand.
  task skew_case(int comm, int nranks, bit halving, int early_steps[$], int length);
    tb_comm_cfg cc = peer_comm(comm, nranks, 0);
    tb_coll coll;
    int unsigned admitted;
    cc.chunk_code = 2;
    cc.window = 4;
    cc.quota = 32;
    if (halving) cc.hd_threshold = 0;
    env.create_comm(cc);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
    erm_dpi_coll_set_key(coll.model, comm, cc.gen, 0);
    env.peer.hold_until = 0;
    env.peer.early_step.delete();
    foreach (early_steps[i]) env.peer.early_step[early_steps[i]] = 1'b1;
    env.peer.setup(coll.model, 0, 0);
    idle(1200 + cfg.transport_latency);
    env.post_member(cc, coll, 0);
    env.wait_expects('{coll.expects[0]}, 60000);
    env.peer.early_step.delete();
    if (env.peer.missing_sends() != 0)
      tb_report::fail($sformatf("p=%0d: %0d sends never seen", nranks, env.peer.missing_sends()));
    count(0, comm, CNT_POOL_ADMIT, admitted);
    if (admitted == 0) tb_report::fail($sformatf("p=%0d: no early chunk was stored", nranks));
  endtask

  // page claim and posting order

  // The bulk collective needs 200 of the 256 pages, and the stream of small ones on the
  // other ring always holds more than 56 unless the bulk one's claim holds them back.
  task claim_starvation();
    tb_comm_cfg stream_comm;
    tb_comm_cfg bulk_comm;
    tb_coll stream[$];
    tb_coll big;
    bit bulk_done = 1'b0;
    int after_bulk = 0;
    start(2);
    stream_comm = env.make_comm(1, 2);
    stream_comm.chunk_code = 2;
    stream_comm.window = 2;
    bulk_comm = env.make_comm(2, 2);
    bulk_comm.ring = 1;
    bulk_comm.chunk_code = 3;
    bulk_comm.window = 25;
    bulk_comm.hd_threshold = 0;
    env.create_comm(stream_comm);
    env.create_comm(bulk_comm);
    fork
      begin
        while (!bulk_done && stream.size() < 150) begin
          if (pending(stream) < 10) begin
            tb_coll coll;
            env.start_coll(stream_comm, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4096, 1'b0, 0, 0, 1'b0, 0,
                           coll);
            stream.push_back(coll);
            if (big != null) after_bulk++;
          end else begin
            @(posedge env.ctl.clk);
          end
        end
      end
      begin
        idle(2000);
        env.start_coll(bulk_comm, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4 * 8192, 1'b0, 0, 0, 1'b0, 0,
                       big);
        env.wait_expects(big.expects, 100000);
        bulk_done = 1'b1;
      end
    join
    env.wait_all(40000);
    $display("CLAIM bulk collective done with %0d small ones posted behind it", after_bulk);
    if (stream.size() >= 150)
      tb_report::fail("the bulk collective finished only after the stream of small ones ended");
  endtask

  function int pending(tb_coll colls[$]);
    int total = 0;
    foreach (colls[i]) begin
      foreach (colls[i].expects[r]) begin
        if (colls[i].expects[r] != null && !colls[i].expects[r].done) begin
          total++;
          break;
        end
      end
    end
    return total;
  endfunction

  // Two linked communicators admitted in opposite orders on the two ranks, each needing 200
  // pages (halving-doubling reserves all 25 buffers of 8 KiB): only the watchdog ends it, and
  // then every page and pool block is free again.
  task order_violation();
    tb_comm_cfg first;
    tb_comm_cfg second;
    tb_coll one;
    tb_coll two;
    tb_coll both[2];
    int watchdogs = 0;
    start();
    set_all(REG_WATCHDOG_LIMIT, 3000);
    first = env.make_comm(1, 2);
    second = env.make_comm(2, 2);
    first.chunk_code = 3;
    first.window = 25;
    first.hd_threshold = 0;
    second.chunk_code = 3;
    second.window = 25;
    second.hd_threshold = 0;
    env.create_comm(first);
    env.create_comm(second);
    one = env.prepare_coll(first, OPC_ALLREDUCE, DT_FP32, OP_SUM, 2 * 8192);
    two = env.prepare_coll(second, OPC_ALLREDUCE, DT_FP32, OP_SUM, 2 * 8192);
    fork
      begin
        env.post_member(first, one, 0);
        env.post_member(second, two, 0);
      end
      begin
        env.post_member(second, two, 1);
        env.post_member(first, one, 1);
      end
    join
    both = '{one, two};
    foreach (both[c]) begin
      foreach (both[c].expects[r]) begin
        both[c].expects[r].allowed = '{ST_OK, ST_ABORT_WATCHDOG, ST_PEER_ABORT};
      end
    end
    env.wait_all(60000);
    foreach (both[c]) begin
      foreach (both[c].expects[r]) begin
        if (both[c].expects[r].done && both[c].expects[r].seen.status == ST_ABORT_WATCHDOG)
          watchdogs++;
      end
    end
    $display("ORDER %0d watchdog aborts, statuses %0d %0d on rank 0 and %0d %0d on rank 1",
             watchdogs, one.expects[0].seen.status, two.expects[0].seen.status,
             one.expects[1].seen.status, two.expects[1].seen.status);
    if (watchdogs == 0) tb_report::fail("the crossed admissions ended without a watchdog abort");
    set_all(REG_WATCHDOG_LIMIT, WATCHDOG_DEFAULT);
    expect_quiet(2000, "the aborts");
    for (int e = 0; e < 2; e++) env.check_idle(e);
    check_returned(100, 0, 1);
  endtask

  // commit between two posts

  // Rank 1's first collective waits for pages held by a copy of 256 KiB on another ring,
  // so rank 1 reaches the commit between the two collectives long after rank 0.
  task commit_skew();
    tb_comm_cfg cc;
    tb_comm_cfg next;
    tb_comm_cfg pressure;
    tb_coll hog;
    tb_coll first;
    tb_coll second;
    tb_expect commits[$];
    start(2);
    cc = env.make_comm(1, 2);
    pressure = env.make_comm(3, 1, 1);
    pressure.ring = 1;
    pressure.chunk_code = 4;
    pressure.window = 16;
    env.create_comm(cc);
    env.create_comm(pressure);
    next = env.make_comm(1, 2);
    next.chunk_code = 1;
    next.gen = 2;

    env.start_coll(pressure, OPC_ALLREDUCE, DT_FP32, OP_SUM, 256 * 1024, 1'b0, 0, 0, 1'b0, 0, hog);
    idle(600);
    first  = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 3000);
    second = env.prepare_coll(next, OPC_ALLREDUCE, DT_FP32, OP_SUM, 5000);
    for (int rank = 0; rank < 2; rank++) begin
      bit refused;
      tb_expect ex;
      env.post_member(cc, first, rank);
      env.sw[rank].shadow(next, rank, refused);
      env.sw[rank].commit(0, next.comm, 0, next.gen, ex);
      commits.push_back(ex);
      env.post_member(next, second, rank);
    end
    env.wait_all(80000);
    if (first.gen != 1 || second.gen != 2 || second.seq != 0)
      tb_report::fail($sformatf(
                      "keys: first gen %0d seq %0d, second gen %0d seq %0d",
                      first.gen,
                      first.seq,
                      second.gen,
                      second.seq
                      ));
    if (commits[0].done && commits[1].done) begin
      $display("COMMIT rank 1 took the commit %0d cycles after rank 0",
               longint'(commits[1].done_cycle) - longint'(commits[0].done_cycle));
      if (commits[1].done_cycle < commits[0].done_cycle + 1000)
        tb_report::fail("rank 1 reached the commit without a skew");
    end
  endtask

  // aborts in mid-packet

  task destroy_mid_packet();
    start();
    env.mem[0].log_reads = 1'b1;
    env.sb.allow_unknown_packets = 1'b1;
    mid_packet_abort(1'b1);
    mid_packet_abort(1'b0);
    for (int e = 0; e < 2; e++) env.check_idle(e);
  endtask

  // Rank 1's 16 KiB chunk crawls into rank 0 at one beat per 25 or 41 cycles. Rank 0's
  // context ends in the middle of it, by a destroy or by its watchdog, and a collective that
  // needs every page is admitted while the rest of the chunk still comes in.
  task mid_packet_abort(bit by_destroy);
    tb_comm_cfg cc;
    tb_comm_cfg big;
    tb_coll victim;
    tb_coll follower;
    tb_packet crawling;
    longint unsigned abort_cycle;
    longint unsigned admit_cycle = 0;
    longint unsigned start_cycle;
    int reads_before;
    int unsigned bound = 512 + cfg.read_latency + cfg.read_jitter + 4 * cfg.write_latency + 200;
    int comm = by_destroy ? 1 : 3;
    cc = env.make_comm(comm, 2);
    cc.chunk_code = 4;
    cc.window = 2;
    cc.quota = 0;
    big = env.make_comm(comm + 1, 2);
    big.chunk_code = 4;
    big.window = 16;
    big.hd_threshold = 0;
    env.create_comm(cc);
    env.create_comm(big);
    env.sw[0].reg_write(REG_WATCHDOG_LIMIT, by_destroy ? WATCHDOG_DEFAULT : 2600);
    victim = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 16384);
    follower = env.prepare_coll(big, OPC_ALLREDUCE, DT_FP32, OP_SUM, 2 * 16384);
    env.transport.rx_gap[0] = by_destroy ? 24 : 40;
    env.post_member(cc, victim, 0);
    env.post_member(big, follower, 0);
    victim.expects[0].allowed = '{by_destroy ? ST_ABORT_DESTROY : ST_ABORT_WATCHDOG};
    idle(1500);
    env.post_member(cc, victim, 1);
    env.post_member(big, follower, 1);
    victim.expects[1].allowed = '{ST_OK, ST_PEER_ABORT};

    // rank 1's chunk on its way in
    start_cycle = tb_cycle;
    forever begin
      tb_packet current = env.transport.rx_current[0];
      if (current != null && current.hdr.pkt_type == PKT_DATA && same_coll(
              current.hdr, victim
          ) && env.transport.rx_beat[0] >= (by_destroy ? 40 : 1))
        break;
      if (tb_cycle - start_cycle > 20000) begin
        tb_report::fail("rank 1's chunk never reached rank 0");
        env.transport.rx_gap[0] = 0;
        return;
      end
      @(posedge env.ctl.clk);
    end
    crawling = env.transport.rx_current[0];
    reads_before = env.mem[0].read_log_addr.size();
    if (by_destroy) begin
      tb_expect ex;
      bit refused;
      abort_cycle = tb_cycle;
      env.sw[0].destroy(cc.comm);

      // a new generation of the communicator at once, behind the follower
      cc.gen = 2;
      create_member(cc, 0, ex);
      env.sw[1].shadow(cc, 1, refused);
      env.sw[1].commit(cc.ring, cc.comm, cc.cq, cc.gen, ex);
    end else begin
      env.wait_expects('{victim.expects[0]}, 20000);
      env.sw[0].reg_write(REG_WATCHDOG_LIMIT, WATCHDOG_DEFAULT);
      abort_cycle = env.mem[0].cpl_write_cycle.exists(victim.expects[0].tag) ?
          env.mem[0].cpl_write_cycle[victim.expects[0].tag] : tb_cycle;
      if (abort_cycle < crawling.header_cycle ||
          (crawling.delivered_cycle != 0 && crawling.delivered_cycle < abort_cycle))
        tb_report::fail("the watchdog abort came outside the chunk, the case was missed");
    end

    // the follower's first source read, once it has the pages
    start_cycle = tb_cycle;
    while (admit_cycle == 0 && tb_cycle - start_cycle < 20000) begin
      for (int i = reads_before; i < env.mem[0].read_log_addr.size(); i++) begin
        longint unsigned addr = env.mem[0].read_log_addr[i];
        if (addr >= follower.src[0] && addr < follower.src[0] + follower.length) begin
          admit_cycle = env.mem[0].read_log_cycle[i];
          break;
        end
      end
      @(posedge env.ctl.clk);
    end
    $display("MID %s at %0d, chunk beat %0d of %0d, follower reads at %0d, chunk done at %0d",
             by_destroy ? "destroy" : "watchdog", abort_cycle, env.transport.rx_beat[0],
             crawling.data.size(), admit_cycle, crawling.delivered_cycle);
    if (admit_cycle == 0) tb_report::fail("the follower was never admitted");
    else if (by_destroy && admit_cycle > abort_cycle + bound)
      tb_report::fail($sformatf(
                      "follower admitted %0d cycles after the destroy, bound %0d",
                      admit_cycle - abort_cycle,
                      bound
                      ));
    if (crawling.delivered_cycle != 0 && crawling.delivered_cycle < admit_cycle)
      tb_report::fail("the chunk was all in before the follower started, the case was missed");
    wait_delivered(crawling, 20000);
    env.transport.rx_gap[0] = 0;
    if (by_destroy && victim.expects[0].done && victim.expects[0].done_cycle > abort_cycle + bound)
      tb_report::fail($sformatf(
                      "destroy completion %0d cycles after the destroy, bound %0d",
                      victim.expects[0].done_cycle - abort_cycle,
                      bound
                      ));

    begin
      tb_coll after;
      env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 6000, 1'b0, 0, 0, 1'b0, 0, after);
    end
    env.wait_all(80000);
    env.sw[0].reg_write(REG_WATCHDOG_LIMIT, WATCHDOG_DEFAULT);
  endtask

  // aborts with traffic in flight

  // Rank 3 stops taking packets part way in, its watchdog ends its context, and the others
  // follow by abort packets or finish. No pool block is left behind anywhere.
  task abort_in_flight();
    tb_comm_cfg cc;
    tb_coll coll;
    longint unsigned start_cycle;
    if (!need_engines(4)) return;
    start();
    cc = env.make_comm(1, 4);
    env.create_comm(cc);
    env.sw[3].reg_write(REG_WATCHDOG_LIMIT, 2000);
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 16 * 1024, 1'b0, 0, 0, 1'b0, 0, coll);
    for (int rank = 0; rank < 3; rank++) coll.expects[rank].allowed = '{ST_OK, ST_PEER_ABORT};
    coll.expects[3].allowed = '{ST_ABORT_WATCHDOG};

    start_cycle = tb_cycle;
    while (tb_cycle - start_cycle < 20000) begin
      int taken = delivered_data(coll, 2, 3) + delivered_data(coll, 1, 3);
      if (taken >= 3) break;
      @(posedge env.ctl.clk);
    end
    env.transport.rx_hold_header[3] = 1'b1;
    env.wait_expects('{coll.expects[3]}, 20000);
    $display("ABORT rank 3 aborted with %0d packets in flight", env.transport.in_flight());
    env.transport.rx_hold_header[3] = 1'b0;
    env.wait_all(40000);
    env.sw[3].reg_write(REG_WATCHDOG_LIMIT, WATCHDOG_DEFAULT);
    expect_quiet(2000, "the aborts");

    for (int e = 0; e < 4; e++) begin
      int unsigned completions, aborts;
      bit aborted = coll.expects[e].seen.status != ST_OK;
      env.check_idle(e);
      count(e, cc.comm, CNT_COMPLETION, completions);
      count(e, cc.comm, CNT_ABORT, aborts);
      if (completions != int'(!aborted) || aborts != int'(aborted))
        tb_report::fail($sformatf(
                        "engine %0d: COMPLETION %0d ABORT %0d after status %0d",
                        e,
                        completions,
                        aborts,
                        coll.expects[e].seen.status
                        ));
    end
    fork
      pool_probe(101, 0, 1);
      pool_probe(102, 1, 2);
      pool_probe(103, 2, 3);
      pool_probe(104, 3, 0);
    join
  endtask

  // An abort packet that comes before admission is kept in the 8-entry table.
  task early_abort();
    tb_comm_cfg cc;
    tb_coll aborted[$];
    tb_expect commits[$];
    int unsigned drops_before, drops, stale_before, stale, aborts_before;
    start();
    env.sb.check_packets = 1'b0;
    cc = peer_comm(20, 2, 0);
    env.create_comm(cc);
    count(0, 0, CNT_EARLY_ABORT_DROP, drops_before);

    // eight records fill the table, and a repeat is not added twice
    for (int seq = 1; seq <= 8; seq++) inject_abort(cc.comm, cc.gen, seq);
    inject_abort(cc.comm, cc.gen, 3);
    idle(300);
    count(0, 0, CNT_EARLY_ABORT_DROP, drops);
    if (drops != drops_before)
      tb_report::fail($sformatf("EARLY_ABORT_DROP rose by %0d with 8 records", drops - drops_before
                      ));

    // a ninth pushes out the oldest, sequence 1
    inject_abort(cc.comm, cc.gen, 9);
    idle(300);
    count(0, 0, CNT_EARLY_ABORT_DROP, drops);
    if (drops != drops_before + 1)
      tb_report::fail($sformatf("EARLY_ABORT_DROP rose by %0d with 9 records", drops - drops_before
                      ));

    // 0 and 1 run, 2 to 9 end at admission, 10 runs
    peer_coll(cc, 1024);
    peer_coll(cc, 1024);
    aborts_before = env.peer.aborts_seen;
    for (int seq = 2; seq <= 9; seq++) begin
      tb_coll coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 1024);
      env.post_member(cc, coll, 0);
      coll.expects[0].allowed = '{ST_PEER_ABORT};
      aborted.push_back(coll);
    end
    env.wait_all(40000);
    idle(300);
    if (env.peer.aborts_seen - aborts_before != 8)
      tb_report::fail($sformatf(
                      "%0d abort packets for 8 collectives aborted at admission",
                      env.peer.aborts_seen - aborts_before
                      ));
    foreach (aborted[c]) check_abort_packets(aborted[c], 0, ST_PEER_ABORT, 1);
    peer_coll(cc, 1024);

    // an abort of a finished collective is stale
    count(0, cc.comm, CNT_STALE_DROP, stale_before);
    inject_abort(cc.comm, cc.gen, 4);
    idle(300);
    count(0, cc.comm, CNT_STALE_DROP, stale);
    if (stale != stale_before + 1)
      tb_report::fail($sformatf("STALE_DROP rose by %0d, expected 1", stale - stale_before));

    // a commit empties the table without a count
    count(0, 0, CNT_EARLY_ABORT_DROP, drops_before);
    for (int seq = 20; seq < 28; seq++) inject_abort(cc.comm, cc.gen, seq);
    idle(300);
    count(0, 0, CNT_EARLY_ABORT_DROP, drops);
    if (drops != drops_before)
      tb_report::fail($sformatf(
                      "EARLY_ABORT_DROP rose by %0d, records taken at admission not removed",
                      drops - drops_before
                      ));
    commit_all(cc, cc.gen + 1, commits);
    env.wait_expects(commits, 20000);
    cc.gen++;
    count(0, 0, CNT_EARLY_ABORT_DROP, drops_before);
    inject_abort(cc.comm, cc.gen, 0);
    idle(300);
    count(0, 0, CNT_EARLY_ABORT_DROP, drops);
    if (drops != drops_before)
      tb_report::fail($sformatf("EARLY_ABORT_DROP rose by %0d after a commit", drops - drops_before
                      ));
    begin
      tb_coll coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 1024);
      env.post_member(cc, coll, 0);
      coll.expects[0].allowed = '{ST_PEER_ABORT};
      env.wait_expects('{coll.expects[0]}, 20000);
    end
    peer_coll(cc, 1024);
  endtask

  task inject_abort(int comm, int gen, int seq);
    int reason = int'(ST_ABORT_DESTROY);
    tb_packet pkt = header_packet(PEER_BASE + 1, PKT_ABORT, comm, gen, seq, 0, 0, 1, reason);
    env.transport.inject(pkt, 0, 20);
  endtask

  // An aborted collective sent no data and one abort packet to each partner.
  function void check_abort_packets(tb_coll coll, int rank, status_e reason, int partners);
    int e = coll.engines[rank];
    int aborts = 0;
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src != e || !same_coll(pkt.hdr, coll)) continue;
      if (pkt.hdr.pkt_type == PKT_DATA && coll.expects[rank].seen.status == ST_PEER_ABORT)
        tb_report::fail($sformatf("seq %0d sent data after an early abort", coll.seq));
      if (pkt.hdr.pkt_type != PKT_ABORT) continue;
      aborts++;
      if (pkt.hdr.reason != 8'(reason) || int'(pkt.hdr.src_rank) != rank ||
          pkt.hdr.payload_bytes != 0 || pkt.hdr.step != 0 || pkt.hdr.chunk != 0)
        tb_report::fail(
            $sformatf(
            "abort packet %s, expected reason %0d from rank %0d", hdr_string(pkt.hdr), reason, rank
            ));
    end
    if (aborts != partners)
      tb_report::fail($sformatf(
                      "seq %0d: %0d abort packets for %0d partners", coll.seq, aborts, partners));
  endfunction

  // stale floods

  // Header-only packets that only count, back to back at one a cycle, then ones that are
  // answered. Counters must match exactly.
  task stale_flood();
    tb_comm_cfg comms[2];
    start();
    env.sb.allow_unknown_packets = 1'b1;
    env.sb.check_packets = 1'b0;
    foreach (comms[i]) begin
      comms[i] = peer_comm(5 + i, 2, 0);
      env.create_comm(comms[i]);
      peer_coll(comms[i], 256);
    end
    env.peer.model = null;
    flood_counted();
    flood_answered();
    foreach (comms[i]) peer_coll(comms[i], 1024);
  endtask

  task flood_counted();
    tb_packet flood[$];
    int unsigned stale_before[2], stale_after[2], stale_expected[2];
    int unsigned invalid_before, invalid_after, malformed_before, malformed_after;
    int unsigned sent_before, gaps;
    int invalid_expected = 0;
    for (int c = 0; c < 2; c++) begin
      count(0, 5 + c, CNT_STALE_DROP, stale_before[c]);
      stale_expected[c] = 0;
    end
    count(0, 0, CNT_INVALID_COMM, invalid_before);
    count(0, 0, CNT_MALFORMED, malformed_before);

    // 40 of one communicator, then kinds and communicators mixed
    for (int i = 0; i < 280; i++) begin
      int kind = i < 40 ? 0 : i % 6;
      int c = (i < 40 || (i / 3) % 2 == 0) ? 0 : 1;
      tb_packet pkt;
      case (kind)
        0: pkt = header_packet(PEER_BASE + 1, PKT_DATA, 5 + c, 0, i);
        1: pkt = header_packet(PEER_BASE + 1, PKT_RETRY, 5 + c, 1, 0);
        2: pkt = header_packet(PEER_BASE + 1, PKT_ABORT, 5 + c, 1, 0, 0, 0, 1, int'(ST_PEER_ABORT));
        3: pkt = header_packet(PEER_BASE + 1, PKT_DATA, 5 + c, 255, 3, 2, i);
        4: pkt = header_packet(PEER_BASE + 1, PKT_RETRY, 900, 1, i);
        default: pkt = header_packet(PEER_BASE + 1, PKT_ABORT, 901, 1, i, 0, 0, 1, 6);
      endcase
      if (kind < 4) stale_expected[c]++;
      else invalid_expected++;
      flood.push_back(pkt);
    end
    sent_before = env.transport.packets_sent;
    foreach (flood[i]) env.transport.inject(flood[i], 0, 50);
    wait_delivered(flood[$], 5000);
    gaps = 0;
    for (int i = 1; i < flood.size(); i++) begin
      if (flood[i].header_cycle != flood[i-1].header_cycle + 1) gaps++;
    end
    $display("STALE %0d header-only packets in %0d cycles", flood.size(),
             flood[$].header_cycle - flood[0].header_cycle + 1);
    if (gaps != 0)
      tb_report::fail($sformatf("RX paused %0d times in a flood of stale headers", gaps));
    idle(300);
    if (env.transport.packets_sent != sent_before)
      tb_report::fail($sformatf(
                      "%0d packets answered stale ones", env.transport.packets_sent - sent_before));
    for (int c = 0; c < 2; c++) begin
      count(0, 5 + c, CNT_STALE_DROP, stale_after[c]);
      if (stale_after[c] - stale_before[c] != stale_expected[c])
        tb_report::fail($sformatf(
                        "comm %0d STALE_DROP rose by %0d, expected %0d",
                        5 + c,
                        stale_after[c] - stale_before[c],
                        stale_expected[c]
                        ));
    end
    count(0, 0, CNT_INVALID_COMM, invalid_after);
    count(0, 0, CNT_MALFORMED, malformed_after);
    if (invalid_after - invalid_before != invalid_expected)
      tb_report::fail(
          $sformatf(
          "INVALID_COMM rose by %0d, expected %0d", invalid_after - invalid_before, invalid_expected
          ));
    if (malformed_after != malformed_before) tb_report::fail("MALFORMED rose in the stale flood");
  endtask

  // Data of finished sequences is answered with aborts, data of an invalid communicator with
  // retries, each exactly once.
  task flood_answered();
    tb_packet flood[$];
    int unsigned seq_before[2], seq_after[2], invalid_before, invalid_after;
    int aborts[2] = '{0, 0};
    int retries = 0;
    bit retry_seen[int];
    int log_start = env.transport.tx_log.size();
    for (int c = 0; c < 2; c++) count(0, 5 + c, CNT_SEQ_DROP, seq_before[c]);
    count(0, 0, CNT_INVALID_COMM, invalid_before);
    for (int i = 0; i < 96; i++) begin
      if (i % 3 == 2) flood.push_back(header_packet(PEER_BASE + 1, PKT_DATA, 902, 1, i, 1, i));
      else flood.push_back(header_packet(PEER_BASE + 1, PKT_DATA, 5 + i % 2, 1, 0, 1, i));
    end
    foreach (flood[i]) env.transport.inject(flood[i], 0, 50);
    wait_delivered(flood[$], 5000);
    idle(500);
    for (int i = log_start; i < env.transport.tx_log.size(); i++) begin
      tb_packet pkt = env.transport.tx_log[i];
      erm_hdr_t hdr = pkt.hdr;
      if (pkt.src != 0) continue;
      if (pkt.dst != PEER_BASE + 1)
        tb_report::fail($sformatf("answer on the wrong handle: %s", hdr_string(hdr)));
      if (hdr.pkt_type == PKT_ABORT && (hdr.comm == 5 || hdr.comm == 6)) begin
        aborts[hdr.comm-5]++;
        if (hdr.gen != 1 || hdr.seq != 0 || hdr.reason != 8'(ST_PEER_ABORT) || hdr.src_rank != 0 ||
            hdr.step != 0 || hdr.chunk != 0)
          tb_report::fail($sformatf("answer to finished data: %s", hdr_string(hdr)));
      end else if (hdr.pkt_type == PKT_RETRY && hdr.comm == 902) begin
        retries++;
        if (hdr.gen != 1 || hdr.step != 1 || hdr.chunk != hdr.seq || hdr.src_rank != 0 ||
            hdr.flags != 0 || hdr.reason != 0 || hdr.dtype != DT_FP32 || hdr.op != OP_SUM)
          tb_report::fail($sformatf("answer to invalid-communicator data: %s", hdr_string(hdr)));
        if (retry_seen.exists(int'(hdr.seq)))
          tb_report::fail($sformatf("two retries for seq %0d", hdr.seq));
        retry_seen[int'(hdr.seq)] = 1'b1;
      end else begin
        tb_report::fail($sformatf("unexpected answer: %s", hdr_string(hdr)));
      end
    end
    for (int c = 0; c < 2; c++) begin
      count(0, 5 + c, CNT_SEQ_DROP, seq_after[c]);
      if (seq_after[c] - seq_before[c] != 32 || aborts[c] != 32)
        tb_report::fail($sformatf(
                        "comm %0d: SEQ_DROP rose by %0d and %0d aborts sent, expected 32",
                        5 + c,
                        seq_after[c] - seq_before[c],
                        aborts[c]
                        ));
    end
    count(0, 0, CNT_INVALID_COMM, invalid_after);
    if (invalid_after - invalid_before != 32 || retries != 32)
      tb_report::fail($sformatf(
                      "INVALID_COMM rose by %0d and %0d retries sent, expected 32",
                      invalid_after - invalid_before,
                      retries
                      ));
  endtask

  // retry flood

  // Both ranks start collectives on their own communicator that the other refuses (quota 0)
  // until it posts them too. Mostly header-only barriers, so retries come at line rate while
  // both TX ports take only every other beat.
  task retry_flood();
    tb_comm_cfg comms[2];
    tb_coll colls[2][$];
    start(2);
    for (int c = 0; c < 2; c++) begin
      comms[c] = env.make_comm(1 + c, 2);
      comms[c].ring = c;
      comms[c].quota = 0;
      env.create_comm(comms[c]);
    end
    set_all(REG_RETRY_HOLDOFF, 2);
    env.transport.tx_stall[0] = 50;
    env.transport.tx_stall[1] = 50;
    for (int i = 0; i < 30; i++) begin
      for (int c = 0; c < 2; c++) begin
        tb_coll coll = env.prepare_coll(
            comms[c], i % 8 == 7 ? OPC_ALLREDUCE : OPC_BARRIER, DT_FP32, OP_SUM, 2048
        );
        env.post_member(comms[c], coll, c);
        colls[c].push_back(coll);
      end
    end
    idle(2500);
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < colls[c].size(); i++) env.post_member(comms[c], colls[c][i], 1 - c);
    end
    env.wait_all(60000);
    env.transport.tx_stall[0] = 0;
    env.transport.tx_stall[1] = 0;
    $display("FLOOD RX stalled %0d and %0d cycles", env.transport.rx_stall_cycles[0],
             env.transport.rx_stall_cycles[1]);

    for (int c = 0; c < 2; c++) begin
      int early = c;
      int late = 1 - c;
      int unsigned sent, received;
      count(late, comms[c].comm, CNT_RETRY_SENT, sent);
      count(early, comms[c].comm, CNT_RETRY_RCVD, received);
      $display("FLOOD comm %0d: %0d retries", comms[c].comm, sent);
      if (sent == 0 || sent != received)
        tb_report::fail($sformatf(
                        "comm %0d: %0d retries sent, %0d received", comms[c].comm, sent, received));
      for (int i = 0; i < colls[c].size(); i++) begin
        check_resends(colls[c][i], early);
        check_stamp(colls[c][i], late);
      end
    end
    for (int e = 0; e < 2; e++) begin
      int unsigned full, own, other;
      count(e, 0, CNT_POOL_FULL, full);
      count(e, comms[0].comm, CNT_RETRY_SENT, own);
      count(e, comms[1].comm, CNT_RETRY_SENT, other);
      if (full != own + other)
        tb_report::fail($sformatf("engine %0d: POOL_FULL %0d, RETRY_SENT %0d", e, full, own + other
                        ));
    end
  endtask

  // source hold

  task source_reuse();
    start();
    env.mem[0].log_reads = 1'b1;
    env.mem[1].log_reads = 1'b1;
    reuse_after_replay();
    reuse_after_resend();
  endtask

  // Rank 1's chunks wait in rank 0's pool while rank 0's TX is held. The single-chunk collective's
  // pair is done at the replay, but its send sits behind the bulk collective's sends.
  task reuse_after_replay();
    tb_comm_cfg cc = env.make_comm(1, 2);
    tb_coll bulk;
    tb_coll single;
    int unsigned admitted;
    cc.chunk_code = 2;
    cc.window = 8;
    cc.quota = 32;
    env.create_comm(cc);
    bulk   = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 16 * 4096);
    single = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4096);
    env.post_member(cc, bulk, 1);
    env.post_member(cc, single, 1);
    env.transport.tx_hold[0] = 1'b1;
    idle(1500);
    env.post_member(cc, bulk, 0);
    env.post_member(cc, single, 0);
    idle(3000);
    if (single.expects[0].done) tb_report::fail("rank 0 completed with its send held in TX");
    env.transport.tx_hold[0] = 1'b0;
    env.wait_all(60000);
    count(0, cc.comm, CNT_POOL_ADMIT, admitted);
    if (admitted == 0) tb_report::fail("nothing went through rank 0's pool");
    for (int rank = 0; rank < 2; rank++) begin
      check_release(bulk, rank);
      check_release(single, rank);
    end
  endtask

  // Rank 0 owes a resend when its TX is held, and rank 1's chunk comes in meanwhile.
  task reuse_after_resend();
    tb_comm_cfg cc = env.make_comm(2, 2);
    tb_coll coll;
    longint unsigned start_cycle;
    int log_start = env.transport.tx_log.size();
    bit refused = 1'b0;
    cc.chunk_code = 2;
    cc.window = 2;
    cc.quota = 0;
    env.create_comm(cc);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4096);
    env.post_member(cc, coll, 0);
    start_cycle = tb_cycle;
    while (!refused && tb_cycle - start_cycle < 20000) begin
      for (int i = log_start; i < env.transport.tx_log.size(); i++) begin
        tb_packet pkt = env.transport.tx_log[i];
        if (pkt.src == 1 && pkt.hdr.pkt_type == PKT_RETRY && same_coll(pkt.hdr, coll))
          refused = 1'b1;
      end
      if (!refused) @(posedge env.ctl.clk);
    end
    env.transport.tx_hold[0] = 1'b1;
    env.post_member(cc, coll, 1);
    idle(2500);
    if (!refused) tb_report::fail("rank 1 never refused rank 0's chunk");
    if (delivered_data(coll, 1, 0) == 0) tb_report::fail("rank 1's chunk did not reach rank 0");
    if (coll.expects[0].done) tb_report::fail("rank 0 completed with its resend held in TX");
    env.transport.tx_hold[0] = 1'b0;
    env.wait_expects(coll.expects, 40000);
    check_resends(coll, 0);
    check_stamp(coll, 1);
    for (int rank = 0; rank < 2; rank++) check_release(coll, rank);
  endtask

  // late creation

  // Rank 0's first data on a new communicator reaches rank 1 before rank 1 created it.
  task late_create();
    tb_comm_cfg cc;
    tb_coll coll;
    tb_expect ex;
    int unsigned invalid_before, invalid_after, received, sent;
    int retries = 0;
    int unnamed = 0;
    start();
    cc = env.make_comm(30, 2);
    cc.chunk_code = 1;
    create_member(cc, 0, ex);
    env.wait_expects('{ex}, 20000);
    count(1, 0, CNT_INVALID_COMM, invalid_before);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 2048 + 512);
    env.post_member(cc, coll, 0);
    idle(2500);
    create_member(cc, 1, ex);
    env.wait_expects('{ex}, 20000);
    count(1, 0, CNT_INVALID_COMM, invalid_after);
    env.post_member(cc, coll, 1);
    env.wait_expects(coll.expects, 40000);
    idle(200);

    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      erm_hdr_t hdr = pkt.hdr;
      if (pkt.src != 1 || hdr.pkt_type != PKT_RETRY || !same_coll(hdr, coll)) continue;
      retries++;
      if (hdr.src_rank == 0) unnamed++;
      if (hdr.step != 1 || hdr.dtype != DT_FP32 || hdr.op != OP_SUM || hdr.flags != 0 ||
          hdr.reason != 0 || hdr.payload_bytes != 0 || hdr.src_rank > 1)
        tb_report::fail($sformatf("retry %s", hdr_string(hdr)));
    end
    count(0, cc.comm, CNT_RETRY_RCVD, received);
    count(1, cc.comm, CNT_RETRY_SENT, sent);
    $display("LATE %0d retries, %0d of them before the communicator existed", retries, unnamed);
    if (unnamed == 0) tb_report::fail("no retry for the communicator not yet created");
    if (invalid_after - invalid_before != unnamed)
      tb_report::fail(
          $sformatf(
          "INVALID_COMM rose by %0d for %0d retries", invalid_after - invalid_before, unnamed));
    if (received != retries || sent != retries - unnamed)
      tb_report::fail($sformatf(
                      "%0d retries seen, RETRY_RCVD %0d, RETRY_SENT %0d", retries, received, sent));
    check_resends(coll, 0);
    check_stamp(coll, 1);
  endtask

  // commit during a drain

  // Rank 0 drains generation 200 for 6,000 cycles and rank 1 for 64, so only rank 0's commit
  // to 80 waits. Both run the next collective on 80.
  task commit_during_drain();
    tb_comm_cfg cc;
    tb_coll coll;
    tb_expect commits[$];
    longint unsigned waited[2];
    start();
    env.sw[0].reg_write(REG_DRAIN_QUIET, 6000);
    env.sw[1].reg_write(REG_DRAIN_QUIET, 64);
    cc = env.make_comm(40, 2);
    cc.gen = 200;
    env.create_comm(cc);
    env.allreduce(cc, 2048);
    commit_all(cc, 250, commits);
    env.wait_expects(commits, 20000);
    env.allreduce(cc, 2048);

    commit_all(cc, 80, commits);
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4096, 1'b0, 0, 0, 1'b0, 0, coll);
    env.wait_all(15000);
    if (!commits[0].done || !commits[1].done) return;
    foreach (waited[e]) waited[e] = commits[e].done_cycle - commits[e].post_cycle;
    $display("DRAIN commit to 80 done after %0d cycles on rank 0 and %0d on rank 1", waited[0],
             waited[1]);
    if (waited[0] < 2000) tb_report::fail("rank 0 did not wait for its drain");
    if (waited[1] > 2000) tb_report::fail("rank 1 waited for a drain it had finished");
    if (coll.gen != 80 || coll.seq != 0)
      tb_report::fail($sformatf("next collective on gen %0d seq %0d", coll.gen, coll.seq));
  endtask

  // mutual aborts

  // Both ranks abort by their watchdogs with RX held, then take everything in flight.
  task mutual_abort();
    tb_comm_cfg cc;
    tb_coll coll;
    start();
    cc = env.make_comm(50, 2);
    env.create_comm(cc);
    set_all(REG_WATCHDOG_LIMIT, 2000);
    env.transport.rx_hold[0] = 1'b1;
    env.transport.rx_hold[1] = 1'b1;
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 8192, 1'b0, 0, 0, 1'b0, 0, coll);
    foreach (coll.expects[r]) coll.expects[r].allowed = '{ST_ABORT_WATCHDOG};
    env.wait_expects(coll.expects, 20000);
    env.transport.rx_hold[0] = 1'b0;
    env.transport.rx_hold[1] = 1'b0;
    expect_quiet(3000, "both ranks aborted");

    for (int e = 0; e < 2; e++) begin
      int partner = 1 - e;
      int own = 0;
      int answers = 0;
      int data = 0;
      int unsigned seq_drops, stale;
      foreach (env.transport.tx_log[i]) begin
        tb_packet pkt = env.transport.tx_log[i];
        if (pkt.src != e || !same_coll(pkt.hdr, coll)) continue;
        if (pkt.hdr.pkt_type == PKT_DATA) data++;
        if (pkt.hdr.pkt_type == PKT_ABORT && pkt.hdr.reason == 8'(ST_ABORT_WATCHDOG)) own++;
        if (pkt.hdr.pkt_type == PKT_ABORT && pkt.hdr.reason == 8'(ST_PEER_ABORT)) answers++;
      end
      count(e, cc.comm, CNT_SEQ_DROP, seq_drops);
      count(partner, cc.comm, CNT_STALE_DROP, stale);
      $display("MUTUAL engine %0d sent %0d data, 1 + %0d aborts", e, data, answers);
      if (own != 1 || answers != int'(seq_drops))
        tb_report::fail($sformatf(
                        "engine %0d sent %0d own aborts and %0d answers for %0d SEQ_DROP",
                        e,
                        own,
                        answers,
                        seq_drops
                        ));
      if (int'(stale) != own + answers)
        tb_report::fail(
            $sformatf(
            "engine %0d: STALE_DROP %0d for %0d abort packets in", partner, stale, own + answers));
    end
    set_all(REG_WATCHDOG_LIMIT, WATCHDOG_DEFAULT);
    env.allreduce(cc, 1024);
  endtask

  // linked communicators

  // X = {0, 1}, Y = {1, 2} and Z = {2, 0}, each needing more than half of scratch, posted
  // in the order X, Y, Z on every engine at its own pace.
  task linked_order();
    tb_comm_cfg comms[3];
    if (!need_engines(3)) return;
    start();
    foreach (comms[i]) begin
      comms[i] = env.make_comm(1 + i, 2, i);
      comms[i].chunk_code = 3;
      comms[i].window = 17;
      comms[i].hd_threshold = 0;
      env.create_comm(comms[i]);
    end
    for (int round = 0; round < 2; round++) begin
      tb_coll colls[3];
      foreach (comms[i])
      colls[i] = env.prepare_coll(comms[i], OPC_ALLREDUCE, DT_FP32, OP_SUM,
                                  (2 + round) * 8192 - 4 * round);
      for (int e = 0; e < 3; e++) begin
        automatic int engine = e;
        fork
          begin
            idle($urandom_range(0, 800));
            foreach (comms[i]) begin
              int rank = comms[i].rank_of(engine);
              if (rank < 0) continue;
              env.post_member(comms[i], colls[i], rank);
              idle($urandom_range(0, 300));
            end
          end
        join_none
      end
      wait fork;
    end
    env.wait_all(100000);
  endtask

  // data checks and ring weights

  task mismatch();
    tb_comm_cfg cc;
    int unsigned aborts, completions;
    start();
    env.sb.check_packets = 1'b0;
    cc = peer_comm(60, 2, 0);
    cc.chunk_code = 1;
    env.create_comm(cc);
    env.peer.hold_until = '1;
    mismatch_case(cc, 0, "datatype", 1'b0);
    mismatch_case(cc, 1, "length", 1'b1);
    mismatch_case(cc, 2, "operation", 1'b0);
    env.peer.hold_until = 0;
    peer_coll(cc, 2048);
    count(0, cc.comm, CNT_ABORT, aborts);
    count(0, cc.comm, CNT_COMPLETION, completions);
    if (aborts != 3 || completions != 1)
      tb_report::fail($sformatf("ABORT %0d COMPLETION %0d, expected 3 and 1", aborts, completions));
  endtask

  // The peer's chunk differs in one field, before or after the engine posted the pair.
  task mismatch_case(tb_comm_cfg cc, int seq, string field, bit early);
    tb_coll coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 2048);
    tb_packet pkt;
    erm_hdr_t hdr;
    int unsigned aborts_before = env.peer.aborts_seen;
    erm_dpi_coll_set_key(coll.model, cc.comm, cc.gen, seq);
    env.peer.setup(coll.model, 0, 0);
    pkt = peer_packet(1, 0);
    hdr = pkt.hdr;
    if (field == "datatype") hdr.dtype = DT_INT32;
    if (field == "operation") hdr.op = OP_MAX;
    if (field == "length") begin
      hdr.payload_bytes = 1024;
      pkt.data = pkt.data[0:8];
      pkt.keep = pkt.keep[0:8];
    end
    retag(pkt, hdr);
    if (early) begin
      env.transport.inject(pkt, 0, 10);
      wait_delivered(pkt, 5000);
    end
    env.post_member(cc, coll, 0);
    coll.expects[0].allowed = '{ST_MISMATCH};
    if (!early) begin
      wait_sent(1, 0, 20000);
      env.transport.inject(pkt, 0, 10);
    end
    env.wait_expects('{coll.expects[0]}, 20000);
    idle(300);
    if (env.peer.aborts_seen - aborts_before != 1)
      tb_report::fail(
          $sformatf("%s mismatch: %0d abort packets", field, env.peer.aborts_seen - aborts_before));
    check_abort_packets(coll, 0, ST_MISMATCH, 1);
  endtask

  // A second copy of the partner's chunk is dropped and counted, whether the first was
  // taken already or still waits in the pool. The copies carry other bytes.
  task duplicate();
    tb_comm_cfg cc;
    tb_coll coll;
    tb_packet original;
    tb_packet copy;
    int unsigned duplicates, admitted;
    start();
    env.sb.check_packets = 1'b0;
    cc = peer_comm(70, 4, 0);
    env.create_comm(cc);
    env.peer.hold_until = '1;

    // after the pair was received
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 1024, 1'b0, 0, 0, 1'b0, 0, coll);
    env.peer.setup(coll.model, 0, 0);
    wait_sent(1, 0, 20000);
    env.transport.inject(peer_packet(1, 0), 0, 10);
    wait_sent(2, 0, 20000);
    copy = corrupted(peer_packet(1, 0));
    env.transport.inject(copy, 0, 10);
    wait_delivered(copy, 5000);
    idle(100);
    count(0, cc.comm, CNT_DUPLICATE, duplicates);
    if (duplicates != 1) tb_report::fail($sformatf("DUPLICATE %0d after a late copy", duplicates));
    env.transport.inject(peer_packet(2, 0), 0, 10);
    env.wait_expects('{coll.expects[0]}, 20000);

    // both copies before the post
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 1024);
    erm_dpi_coll_set_key(coll.model, cc.comm, cc.gen, 1);
    env.peer.setup(coll.model, 0, 0);
    original = peer_packet(1, 0);
    copy = corrupted(peer_packet(1, 0));
    env.transport.inject(original, 0, 10);
    env.transport.inject(copy, 0, 10);
    wait_delivered(copy, 5000);
    idle(100);
    count(0, cc.comm, CNT_DUPLICATE, duplicates);
    count(0, cc.comm, CNT_POOL_ADMIT, admitted);
    if (duplicates != 2 || admitted != 1)
      tb_report::fail($sformatf(
                      "DUPLICATE %0d POOL_ADMIT %0d after two early copies", duplicates, admitted));
    env.post_member(cc, coll, 0);
    wait_sent(2, 0, 20000);
    env.transport.inject(peer_packet(2, 0), 0, 10);
    env.wait_expects('{coll.expects[0]}, 20000);
    env.peer.hold_until = 0;
  endtask

  static function tb_packet corrupted(tb_packet pkt);
    for (int i = 1; i < pkt.data.size(); i++) pkt.data[i] = ~pkt.data[i];
    return pkt;
  endfunction

  // Rings of weight 3 and 1 on rank 0, both always full. Rank 0's 64 contexts wait for rank
  // 1, which frees one at a time. We wait for the refetch of the ring heads after each, so
  // both rings can always be taken, and any four admissions in a row are three to one.
  task wrr_shares();
    tb_comm_cfg comms[2];
    tb_coll colls[2][$];
    int released[2] = '{0, 0};
    int order[$];
    bit [31:0] status;
    int live = 0;
    start(2, 7, 8);
    for (int c = 0; c < 2; c++) begin
      comms[c] = env.make_comm(1 + c, 2);
      comms[c].ring = c;
      comms[c].quota = 32;
      env.create_comm(comms[c]);
    end
    env.sw[0].reg_write(REG_SQ_BASE + SQ_WEIGHT, 3);
    env.mem[0].log_reads = 1'b1;
    for (int i = 0; i < 64; i++) begin
      for (int c = 0; c < 2; c++) begin
        tb_coll coll = env.prepare_coll(comms[c], OPC_ALLREDUCE, DT_FP32, OP_SUM, 128);
        env.post_member(comms[c], coll, 0);
        colls[c].push_back(coll);
      end
    end
    for (int i = 0; i < 100 && live < 64; i++) begin
      idle(100);
      env.sw[0].reg_read(REG_STATUS, status);
      live = int'(status[14:8]);
    end
    if (live != 64) tb_report::fail($sformatf("%0d contexts live on rank 0, expected 64", live));
    idle(1000);

    for (int step = 0; step < 16; step++) begin
      int prior[2];
      int taken[2];
      int c = step % 2;
      longint unsigned start_cycle;
      for (int r = 0; r < 2; r++) prior[r] = admitted_count(colls[r]);
      if (released[c] >= prior[c]) c = 1 - c;
      env.post_member(comms[c], colls[c][released[c]], 1);
      released[c]++;
      start_cycle = tb_cycle;
      do begin
        idle(20);
        for (int r = 0; r < 2; r++) taken[r] = admitted_count(colls[r]) - prior[r];
      end while (taken[0] + taken[1] == 0 && tb_cycle - start_cycle < 10000);
      if (taken[0] + taken[1] != 1) begin
        tb_report::fail($sformatf("%0d admissions for one freed context", taken[0] + taken[1]));
        break;
      end
      order.push_back(taken[0] != 0 ? 0 : 1);
      idle(2 * (cfg.read_latency + cfg.read_jitter));
    end
    begin
      string rings = "";
      foreach (order[i]) rings = {rings, order[i] == 0 ? "0" : "1"};
      $display("WRR rings of the admissions in turn: %s", rings);
    end
    for (int i = 0; i + 4 <= order.size(); i++) begin
      int heavy = 0;
      for (int k = i; k < i + 4; k++) if (order[k] == 0) heavy++;
      if (heavy != 3) begin
        tb_report::fail(
            $sformatf(
            "admissions %0d to %0d: %0d from the ring of weight 3, expected 3", i, i + 3, heavy));
        break;
      end
    end
    for (int c = 0; c < 2; c++) begin
      while (released[c] < colls[c].size()) begin
        env.post_member(comms[c], colls[c][released[c]], 1);
        released[c]++;
      end
    end
    env.wait_all(100000);
  endtask

  // collectives whose source rank 0 has started to read, so admitted there
  function int admitted_count(tb_coll colls[$]);
    bit read[longint unsigned];
    int total = 0;
    foreach (env.mem[0].read_log_addr[i]) read[env.mem[0].read_log_addr[i]] = 1'b1;
    foreach (colls[i]) if (read.exists(colls[i].src[0])) total++;
    return total;
  endfunction
endclass
