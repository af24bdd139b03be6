// Directed tests of match state, pool blocks and counters across collectives and incarnations
class tb_tests_match_life;
  tb_env env;
  tb_cfg cfg;
  tb_tests_review review;
  tb_peer peers[$];

  localparam int unsigned WATCHDOG_SHORT = 20000;
  localparam int unsigned COLL_LIMIT = 60000;
  localparam bit [31:0] FREE_ALL = 32'h0040_0100;

  // when the peer's data of a collective arrives
  localparam int ARRIVE_PAIR = 0;
  localparam int ARRIVE_BEFORE = 1;
  localparam int ARRIVE_TAKEN = 2;
  localparam int ARRIVE_FIRST = 3;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    review   = new(env);
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "match_recreate_same_gen",
        "match_remap_retry_rank",
        "match_other_comm_retry_rank",
        "pool_header_only_quota",
        "destroyed_comm_counters"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_match_life tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "match_recreate_same_gen": recreate_same_gen();
      "match_remap_retry_rank": remap_retry_rank();
      "match_other_comm_retry_rank": other_comm_retry_rank();
      "pool_header_only_quota": header_only_quota();
      "destroyed_comm_counters": destroyed_comm_counters();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  // common steps

  function void peer_defaults(tb_peer peer);
    peer.hold_until = 0;
    peer.early_step.delete();
    peer.release_on.delete();
    peer.refuse.delete();
    peer.refuse_until = 0;
    peer.retry_delay  = 0;
  endfunction

  // peer models for three collectives at once, beside the environment's own
  task make_peers();
    while (peers.size() < 3) begin
      tb_peer peer = new(cfg, env.transport);
      peers.push_back(peer);
      env.transport.peers.push_back(peer);
      fork
        peer.run();
      join_none
    end
  endtask

  task read_free(output bit [31:0] value);
    env.sw[0].reg_read(tb_tests_errors::REG_FREE_COUNT, value);
  endtask

  // FREE_COUNT settles once the last context has let go of its pages and blocks
  task expect_free(bit [31:0] expected, string after);
    bit [31:0] value;
    longint unsigned start_cycle = tb_cycle;
    do read_free(value); while (value != expected && tb_cycle - start_cycle < 5000);
    if (value != expected)
      tb_report::fail($sformatf("FREE_COUNT %08h %s, expected %08h", value, after, expected));
  endtask

  task wait_live(int live, int unsigned limit);
    bit [31:0] status;
    longint unsigned start_cycle = tb_cycle;
    forever begin
      env.sw[0].reg_read(REG_STATUS, status);
      if (int'(status[14:8]) == live) return;
      if (tb_cycle - start_cycle > limit) begin
        tb_report::fail(
            $sformatf("%0d contexts live after %0d cycles, expected %0d", status[14:8], limit, live
            ));
        return;
      end
    end
  endtask

  task counters(int comm, output int unsigned values[8]);
    for (int i = 0; i < 8; i++) review.count(0, comm, cnt_idx_e'(i), values[i]);
  endtask

  // a data packet with a blank payload, as a partner that the test plays would send it
  function tb_packet data_packet(int src, int comm, int gen, int seq, int step, int chunk,
                                 int bytes, int src_rank, dtype_e dtype = DT_FP32,
                                 redop_e op = OP_SUM);
    tb_packet pkt = new();
    erm_hdr_t hdr = '0;
    hdr.pkt_type = PKT_DATA;
    hdr.comm = comm_id_t'(comm);
    hdr.gen = gen_t'(gen);
    hdr.seq = seq_t'(seq);
    hdr.step = step_t'(step);
    hdr.chunk = chunk_t'(chunk);
    hdr.dtype = dtype;
    hdr.op = op;
    hdr.src_rank = rank_t'(src_rank);
    hdr.payload_bytes = 32'(bytes);
    pkt.src = src;
    pkt.set_header(hdr);
    for (int offset = 0; offset < bytes; offset += LINE_BYTES)
    pkt.add_payload({32{32'hC0DE_0000 | 32'(offset)}},
                    (bytes - offset) < LINE_BYTES ? bytes - offset : LINE_BYTES);
    return pkt;
  endfunction

  task inject_all(tb_packet list[$]);
    foreach (list[i]) env.transport.inject(list[i], 0, 20);
    foreach (list[i]) review.wait_delivered(list[i], 20000);
  endtask

  // retries of engine 0 in the TX log from index first on
  function void retries_since(int first, ref tb_packet found[$]);
    found.delete();
    for (int i = first; i < env.transport.tx_log.size(); i++) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src == 0 && pkt.hdr.pkt_type == PKT_RETRY) found.push_back(pkt);
    end
  endfunction

  // Each refused packet got exactly one retry, back on the handle it came in on, with the
  // header the model builds from the communicator as it stands now.
  function void check_retries(tb_packet refused[$], tb_packet seen[$], string what);
    bit used[int];
    int missing = 0;
    int wrong = 0;
    foreach (refused[r]) begin
      bit [143:0] want_bits;
      erm_hdr_t want;
      int hits = 0;
      erm_dpi_retry(env.sw[0].model, refused[r].hdr, want_bits);
      want = want_bits;
      foreach (seen[s]) begin
        if (used.exists(s)) continue;
        if (seen[s].hdr.comm != want.comm || seen[s].hdr.gen != want.gen ||
            seen[s].hdr.seq != want.seq || seen[s].hdr.step != want.step ||
            seen[s].hdr.chunk != want.chunk)
          continue;
        used[s] = 1'b1;
        hits++;
        if (seen[s].hdr != want || seen[s].dst != refused[r].src) begin
          if (wrong == 0)
            tb_report::fail($sformatf(
                            "%s: retry %s towards endpoint %0d, expected %s towards %0d",
                            what,
                            hdr_string(
                                seen[s].hdr
                            ),
                            seen[s].dst,
                            hdr_string(
                                want
                            ),
                            refused[r].src
                            ));
          wrong++;
        end
      end
      if (hits != 1) begin
        if (missing == 0)
          tb_report::fail(
              $sformatf("%s: %0d retries for %s, expected 1", what, hits, hdr_string(refused[r].hdr)
              ));
        missing++;
      end
    end
    if (wrong > 1 || missing > 1)
      tb_report::fail($sformatf(
                      "%s: %0d of %0d refused packets without exactly one retry, %0d retries wrong",
                      what,
                      missing,
                      refused.size(),
                      wrong
                      ));
    if (used.size() != seen.size())
      tb_report::fail(
          $sformatf(
          "%s: %0d retries for packets that were not refused", what, seen.size() - used.size()));
  endfunction

  // Every retry the engine sent in a stretch of traffic with the peer model carries the
  // model's header, so the rank of the active entry.
  function void check_peer_retries(int first, string what);
    tb_packet seen[$];
    retries_since(first, seen);
    foreach (seen[s]) begin
      bit [143:0] want_bits;
      erm_hdr_t want;
      erm_hdr_t refused = seen[s].hdr;
      refused.pkt_type = PKT_DATA;
      erm_dpi_retry(env.sw[0].model, refused, want_bits);
      want = want_bits;
      if (seen[s].hdr != want)
        tb_report::fail($sformatf(
                        "%s: retry %s, expected %s", what, hdr_string(seen[s].hdr), hdr_string(want)
                        ));
    end
  endfunction

  // An allreduce of engine 0 against a peer model, not yet posted. The peer's data of a step
  // goes once the engine sent its half of the pair (ARRIVE_PAIR), before our post
  // (ARRIVE_BEFORE), or as soon as the engine has taken the command (ARRIVE_TAKEN), which is
  // before our post of the pair because the source load alone takes longer. ARRIVE_FIRST
  // sends the first step as ARRIVE_TAKEN and the rest as ARRIVE_PAIR.
  function tb_coll peer_prepare(tb_peer peer, tb_comm_cfg cc, int seq, int length, int arrive);
    int first_step = 64;
    tb_coll coll;
    peer_defaults(peer);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
    erm_dpi_coll_set_key(coll.model, cc.comm, cc.gen, seq);
    peer.setup(coll.model, cc.peer_rank, 0);
    for (int i = 0; i < peer.count; i++) begin
      int step = int'(peer.hdr[i].step);
      if (peer.outgoing[i] != 0) continue;
      if (arrive == ARRIVE_BEFORE || arrive == ARRIVE_TAKEN) peer.early_step[step] = 1'b1;
      if (step < first_step) first_step = step;
    end
    if (arrive == ARRIVE_FIRST) peer.early_step[first_step] = 1'b1;
    if (arrive == ARRIVE_TAKEN || arrive == ARRIVE_FIRST) peer.hold_until = '1;
    return coll;
  endfunction

  task wait_early(tb_peer peer, string what);
    longint unsigned start_cycle = tb_cycle;
    if (peer.hold_until != 0) return;
    for (int i = 0; i < peer.count; i++) begin
      if (peer.outgoing[i] != 0 || !peer.early_step.exists(int'(peer.hdr[i].step))) continue;
      while (!peer.released[i] || peer.released_pkt[i].delivered_cycle == 0) begin
        if (tb_cycle - start_cycle > 20000) begin
          tb_report::fail($sformatf("%s: early packets not taken", what));
          return;
        end
        @(posedge env.ctl.clk);
      end
    end
  endtask

  // Held peers go once SQ_HEAD has passed their command.
  task release_taken(tb_coll colls[$], tb_peer held[$], int rank);
    longint unsigned start_cycle = tb_cycle;
    int ring = env.sw[0].ring_log2[0];
    while (held.size() != 0) begin
      bit [31:0] head;
      env.sw[0].reg_read(REG_SQ_BASE + SQ_HEAD, head);
      for (int i = held.size() - 1; i >= 0; i--) begin
        int mask = (1 << ring) - 1;
        int slot = (colls[i].expects[rank].sq_head - 1) & mask;
        int tail = env.sw[0].ring_tail[0];
        // taken when the slot is no longer between head and tail
        if (((slot - int'(head[15:0])) & mask) >= ((tail - int'(head[15:0])) & mask)) begin
          held[i].hold_until = 0;
          held.delete(i);
          colls.delete(i);
        end
      end
      if (tb_cycle - start_cycle > 20000) begin
        tb_report::fail("commands not taken within 20000 cycles");
        return;
      end
    end
  endtask

  task peer_post(tb_comm_cfg cc, tb_coll coll, int seq);
    env.post_member(cc, coll, 0);
    if (coll.seq != seq || coll.gen != cc.gen)
      tb_report::fail($sformatf(
                      "testbench: comm %0d posted as gen %0d seq %0d, expected gen %0d seq %0d",
                      cc.comm,
                      coll.gen,
                      coll.seq,
                      cc.gen,
                      seq
                      ));
  endtask

  function void peer_done(tb_peer peer, string what);
    if (peer.missing_sends() != 0)
      tb_report::fail($sformatf("%s: %0d sends never seen by the peer", what, peer.missing_sends()
                      ));
    peer_defaults(peer);
    peer.model = null;
  endfunction

  // one allreduce at a time against the environment's peer model
  task peer_allreduce(tb_comm_cfg cc, int seq, int length, int arrive, output tb_coll coll);
    string what = $sformatf("comm %0d seq %0d", cc.comm, seq);
    int first_log = env.transport.tx_log.size();
    coll = peer_prepare(env.peer, cc, seq, length, arrive);
    wait_early(env.peer, what);
    peer_post(cc, coll, seq);
    if (env.peer.hold_until != 0) begin
      tb_coll colls[$];
      tb_peer held [$];
      colls.push_back(coll);
      held.push_back(env.peer);
      release_taken(colls, held, cc.peer_rank);
    end
    env.wait_expects('{coll.expects[cc.peer_rank]}, COLL_LIMIT);
    peer_done(env.peer, what);
    check_peer_retries(first_log, what);
  endtask

  // a collective that stays live because its partners never send, not yet posted
  task post_stuck(tb_comm_cfg cc, int length, output tb_coll coll);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
    env.post_member(cc, coll, 0);
    coll.expects[cc.peer_rank].allowed = '{ST_ABORT_DESTROY};
  endtask

  // created again with the same generation

  // Communicator 370 on engine 0 at a survivor rank, p = 2 to 5, is created with generation
  // g and runs three allreduces at once. It is then destroyed and created again with g four
  // times, with three allreduces each time, so the keys of one incarnation come back in the
  // next. From the second incarnation on, the peers' data comes before our posts, between
  // our command and our post of the pair, and after it, in turns. Every collective must
  // finish OK with DUPLICATE 0, and a short watchdog ends a hang early.
  task recreate_same_gen();
    int ranks[4] = '{1, 0, 2, 3};
    localparam int GEN = 77;
    localparam int LENGTH = 4096;
    review.start();
    make_peers();
    env.sb.check_packets = 1'b0;
    env.sw[0].reg_write(REG_WATCHDOG_LIMIT, WATCHDOG_SHORT);
    for (int p = 2; p <= 5; p++) begin
      tb_comm_cfg cc = review.peer_comm(370, p, ranks[p-2]);
      cc.chunk_code = 0;
      cc.window = 2;
      cc.quota = 48;
      cc.gen = GEN;
      for (int incarnation = 0; incarnation < 5; incarnation++) begin
        int unsigned values[8];
        tb_coll colls[$];
        tb_peer held[$];
        tb_coll held_colls[$];
        tb_expect list[$];
        string where = $sformatf("p %0d rank %0d incarnation %0d", p, cc.peer_rank, incarnation);
        if (p > 2 || incarnation > 0) env.sw[0].destroy(cc.comm);
        env.create_comm(cc);
        counters(cc.comm, values);
        foreach (values[i])
        if (values[i] != 0)
          tb_report::fail($sformatf(
                          "%s: counter %0d reads %0d after the creation", where, i, values[i]));

        // the first incarnation only runs to completion
        for (int seq = 0; seq < 3; seq++) begin
          int arrive = incarnation == 0 ? ARRIVE_PAIR : (seq + incarnation) % 4;
          colls.push_back(peer_prepare(peers[seq], cc, seq, LENGTH, arrive));
          if (peers[seq].hold_until != 0) begin
            held.push_back(peers[seq]);
            held_colls.push_back(colls[seq]);
          end
        end
        foreach (colls[seq]) wait_early(peers[seq], $sformatf("%s seq %0d", where, seq));
        foreach (colls[seq]) begin
          peer_post(cc, colls[seq], seq);
          list.push_back(colls[seq].expects[cc.peer_rank]);
        end
        release_taken(held_colls, held, cc.peer_rank);
        env.wait_expects(list, COLL_LIMIT);
        foreach (colls[seq]) peer_done(peers[seq], $sformatf("%s seq %0d", where, seq));

        counters(cc.comm, values);
        if (values[int'(CNT_DUPLICATE)] != 0 || values[int'(CNT_RETRY_SENT)] != 0)
          tb_report::fail($sformatf(
                          "%s: DUPLICATE %0d and RETRY_SENT %0d with room in the pool",
                          where,
                          values[int'(CNT_DUPLICATE)],
                          values[int'(CNT_RETRY_SENT)]
                          ));
        if (values[int'(CNT_COMPLETION)] != 3)
          tb_report::fail($sformatf(
                          "%s: COMPLETION %0d, expected 3", where, values[int'(CNT_COMPLETION)]));
        expect_free(FREE_ALL, {"after ", where});
        $display("MATCH %s done at cycle %0d", where, tb_cycle);
        if (tb_report::errors != 0) return;
      end
    end
    env.check_idle(0);
  endtask

  // retries of a context slot used before

  // The collective of communicator 180 at rank 6, quota 0, waits for its fold partner. Data of
  // its own later steps, of a later sequence number and of the next generation is refused,
  // and each retry must carry rank 6.
  task refuse_at_rank(tb_comm_cfg cc, string what);
    tb_coll coll;
    tb_packet refused[$];
    tb_packet seen[$];
    int unsigned sent_before, sent_after, full_before, full_after;
    int first_log;
    env.peer.model = null;
    env.sb.allow_unknown_packets = 1'b1;
    post_stuck(cc, 1024, coll);
    wait_live(1, 20000);
    review.idle(200);
    review.count(0, cc.comm, CNT_RETRY_SENT, sent_before);
    review.count(0, 0, CNT_POOL_FULL, full_before);
    first_log = env.transport.tx_log.size();

    // rank 6 is survivor 3, so rank 4 is its step-1 partner and rank 2 its step-2 partner
    refused.push_back(data_packet(PEER_BASE + 1, cc.comm, coll.gen, coll.seq, 1, 0, 1024, 4));
    refused.push_back(data_packet(PEER_BASE + 2, cc.comm, coll.gen, coll.seq, 2, 0, 1024, 2));
    refused.push_back(data_packet(PEER_BASE + 1, cc.comm, coll.gen, coll.seq + 3, 1, 0, 1024, 4));
    refused.push_back(data_packet(PEER_BASE + 3, cc.comm, (coll.gen + 1) % 256, 0, 3, 0, 1024, 11));
    inject_all(refused);
    review.idle(400);
    retries_since(first_log, seen);
    check_retries(refused, seen, what);
    review.count(0, cc.comm, CNT_RETRY_SENT, sent_after);
    review.count(0, 0, CNT_POOL_FULL, full_after);
    if (sent_after - sent_before != 4 || full_after - full_before != 4)
      tb_report::fail($sformatf(
                      "%s: RETRY_SENT rose by %0d and POOL_FULL by %0d, expected 4",
                      what,
                      sent_after - sent_before,
                      full_after - full_before
                      ));
    env.sw[0].destroy(cc.comm);
    env.wait_expects('{coll.expects[cc.peer_rank]}, 20000);
    expect_free(FREE_ALL, {what, ", after the destroy"});
  endtask

  // Communicator 180, p = 12, runs three allreduces at rank 0 and is then remapped to rank 6
  // by an OK commit with quota 0.
  task remap_retry_rank();
    tb_comm_cfg cc;
    tb_expect   commits[$];
    review.start();
    env.sb.check_packets = 1'b0;
    cc = review.peer_comm(180, 12, 0);
    cc.chunk_code = 0;
    cc.window = 2;
    cc.quota = 0;
    cc.gen = 20;
    env.create_comm(cc);
    for (int seq = 0; seq < 3; seq++) begin
      tb_coll coll;
      peer_allreduce(cc, seq, 1024, ARRIVE_PAIR, coll);
    end
    if (tb_report::errors != 0) return;

    cc.peer_rank = 6;
    cc.gen = 21;
    review.commit_all(cc, cc.gen, commits);
    env.wait_expects(commits, 20000);
    refuse_at_rank(cc, "remapped to rank 6");
  endtask

  // Communicator 181 at rank 1 of two fills all 64 contexts with barriers, which finish. Then
  // communicator 180 is created at rank 6 of 12 with quota 0, and its collective takes a
  // context that communicator 181 used.
  task other_comm_retry_rank();
    tb_comm_cfg other;
    tb_comm_cfg cc;
    tb_coll barriers[$];
    tb_packet partner[$];
    tb_expect list[$];
    review.start(1, 7, 8);
    env.sb.check_packets = 1'b0;
    env.sb.allow_unknown_packets = 1'b1;
    env.peer.model = null;
    other = review.peer_comm(181, 2, 1);
    other.quota = 64;
    other.gen = 5;
    env.create_comm(other);
    for (int seq = 0; seq < 64; seq++) begin
      tb_coll coll = env.prepare_coll(other, OPC_BARRIER, DT_FP32, OP_SUM, 0);
      env.post_member(other, coll, 0);
      barriers.push_back(coll);
      list.push_back(coll.expects[other.peer_rank]);
    end
    wait_live(64, 20000);

    // rank 0's barrier packets, header-only with dtype_op 0
    for (int seq = 0; seq < 64; seq++)
      partner.push_back(data_packet(
                        PEER_BASE + 1, other.comm, other.gen, seq, 1, 0, 0, 0, DT_FP64, OP_SUM));
    inject_all(partner);
    env.wait_expects(list, 20000);
    expect_free(FREE_ALL, "after the barriers");
    if (tb_report::errors != 0) return;

    cc = review.peer_comm(180, 12, 6);
    cc.chunk_code = 0;
    cc.window = 2;
    cc.quota = 0;
    cc.gen = 20;
    env.create_comm(cc);
    refuse_at_rank(cc, "rank 6 after another communicator");
  endtask

  // header-only unexpected packets

  // Communicator 200 with quota 1 gets 70 header-only data packets of later sequence numbers.
  // Each needs one block, so the first is stored and the other 69 are refused with retries.
  task header_only_quota();
    tb_comm_cfg cc;
    tb_packet sent[$];
    tb_packet refused[$];
    tb_packet seen[$];
    int unsigned prior[8], later[8], full_before, full_after;
    int blocks = erm_dpi_pool_blocks(0);
    int stored;
    int first_log;
    bit [31:0] free_count;
    review.start();
    env.sb.allow_unknown_packets = 1'b1;
    env.peer.model = null;
    cc = review.peer_comm(200, 2, 0);
    cc.quota = 1;
    cc.gen = 9;
    env.create_comm(cc);
    stored = cc.quota / blocks;
    counters(cc.comm, prior);
    review.count(0, 0, CNT_POOL_FULL, full_before);
    first_log = env.transport.tx_log.size();

    for (int i = 0; i < 70; i++) begin
      tb_packet pkt = data_packet(
          PEER_BASE + 1, cc.comm, cc.gen, 1 + i, 1, 0, 0, 1, DT_FP64, OP_SUM
      );
      sent.push_back(pkt);
      if (i >= stored) refused.push_back(pkt);
    end
    inject_all(sent);
    review.idle(500);

    counters(cc.comm, later);
    review.count(0, 0, CNT_POOL_FULL, full_after);
    if (later[int'(CNT_POOL_ADMIT)] - prior[int'(CNT_POOL_ADMIT)] != stored)
      tb_report::fail($sformatf(
                      "POOL_ADMIT rose by %0d, expected %0d",
                      later[int'(CNT_POOL_ADMIT)] - prior[int'(CNT_POOL_ADMIT)],
                      stored
                      ));
    if (later[int'(CNT_RETRY_SENT)] - prior[int'(CNT_RETRY_SENT)] != refused.size() ||
        full_after - full_before != refused.size())
      tb_report::fail($sformatf(
                      "RETRY_SENT rose by %0d and POOL_FULL by %0d, expected %0d",
                      later[int'(CNT_RETRY_SENT)] - prior[int'(CNT_RETRY_SENT)],
                      full_after - full_before,
                      refused.size()
                      ));
    if (later[int'(CNT_DUPLICATE)] != prior[int'(CNT_DUPLICATE)])
      tb_report::fail("DUPLICATE rose for packets of distinct sequence numbers");
    read_free(free_count);
    if (free_count != FREE_ALL - (32'(stored * blocks) << 16))
      tb_report::fail($sformatf(
                      "FREE_COUNT %08h with %0d header-only packets stored, expected %08h",
                      free_count,
                      later[int'(CNT_POOL_ADMIT)] - prior[int'(CNT_POOL_ADMIT)],
                      FREE_ALL - (32'(stored * blocks) << 16)
                      ));
    retries_since(first_log, seen);
    check_retries(refused, seen, "header-only packets");

    env.sw[0].destroy(cc.comm);
    expect_free(FREE_ALL, "after the destroy");
  endtask

  // counters of a destroyed communicator

  // Communicator 440 runs one allreduce and is destroyed. Three and then five more data
  // packets for it count only INVALID_COMM, and each gets a retry with rank 0.
  task destroyed_comm_counters();
    tb_comm_cfg cc;
    tb_coll coll;
    int unsigned kept[8], seen_values[8];
    int unsigned invalid_before, invalid_after;
    int burst[2] = '{3, 5};
    int sent = 0;
    review.start();
    env.sb.check_packets = 1'b0;
    cc = review.peer_comm(440, 2, 0);
    cc.chunk_code = 0;
    cc.window = 2;
    cc.quota = 8;
    cc.gen = 3;
    env.create_comm(cc);
    peer_allreduce(cc, 0, 4096, ARRIVE_FIRST, coll);
    counters(cc.comm, kept);
    if (kept[int'(CNT_COMPLETION)] != 1)
      tb_report::fail($sformatf("COMPLETION %0d after one allreduce", kept[int'(CNT_COMPLETION)]));

    env.sw[0].destroy(cc.comm);
    env.sb.allow_unknown_packets = 1'b1;
    counters(cc.comm, seen_values);
    foreach (kept[i])
      if (seen_values[i] != kept[i])
        tb_report::fail(
            $sformatf("counter %0d went from %0d to %0d at the destroy", i, kept[i], seen_values[i]
            ));

    foreach (burst[b]) begin
      tb_packet list[$];
      tb_packet seen[$];
      int first_log = env.transport.tx_log.size();
      review.count(0, 0, CNT_INVALID_COMM, invalid_before);
      for (int i = 0; i < burst[b]; i++) begin
        int kind = sent % 4;
        case (kind)
          0: list.push_back(data_packet(PEER_BASE + 1, cc.comm, cc.gen, 0, 1, sent % 4, 1024, 1));
          1: list.push_back(data_packet(PEER_BASE + 1, cc.comm, cc.gen, 1 + sent, 1, 0, 1024, 1));
          2:
          list.push_back(data_packet(
                         PEER_BASE + 1, cc.comm, cc.gen, 2 + sent, 1, 0, 0, 1, DT_FP64, OP_SUM));
          default:
          list.push_back(data_packet(PEER_BASE + 1, cc.comm, (cc.gen + 1) % 256, sent, 1, 0, 4096, 1
                         ));
        endcase
        sent++;
      end
      inject_all(list);
      review.idle(400);
      counters(cc.comm, seen_values);
      foreach (kept[i])
      if (seen_values[i] != kept[i])
        tb_report::fail($sformatf(
                        "counter %0d went from %0d to %0d with %0d packets after the destroy",
                        i,
                        kept[i],
                        seen_values[i],
                        sent
                        ));
      review.count(0, 0, CNT_INVALID_COMM, invalid_after);
      if (invalid_after - invalid_before != burst[b])
        tb_report::fail(
            $sformatf(
            "INVALID_COMM rose by %0d for %0d packets", invalid_after - invalid_before, burst[b]));
      retries_since(first_log, seen);
      check_retries(list, seen, $sformatf("%0d packets after the destroy", sent));
    end
    expect_free(FREE_ALL, "after the packets");

    // a new incarnation starts from zero
    env.create_comm(cc);
    counters(cc.comm, seen_values);
    foreach (seen_values[i])
      if (seen_values[i] != 0)
        tb_report::fail($sformatf("counter %0d reads %0d after the creation", i, seen_values[i]));
    env.check_idle(0);
  endtask
endclass
