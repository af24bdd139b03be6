// Directed tests of the receive side under pressure: back-pressure, pool hits, late retries
class tb_tests_rx_pressure;
  tb_env env;
  tb_cfg cfg;
  tb_tests_review review;
  tb_peer peers[$];

  // RX port record of every engine
  int unsigned rx_headers[MAX_ENGINES];
  int unsigned rx_withdrawn[MAX_ENGINES];
  int unsigned delivered_at_start;

  // next sequence number of each communicator of engine 0
  int seq_next[int];

  // communicators kept apart from the ones under test
  localparam int STALE_COMM = 3;
  localparam int STALE_GEN = 40;
  localparam int INVALID_COMM_ID = 900;
  localparam bit [31:0] FREE_ALL = 32'h0040_0100;

  // a received header this close to our own send of its pair counts as arriving at the post
  localparam int AT_WINDOW = 8;

  // arrival classes
  localparam int BEFORE = 0;
  localparam int AT = 1;
  localparam int AFTER = 2;

  // retry outcomes
  localparam int RESENT = 0;
  localparam int COUNTED = 1;
  localparam int STALE = 2;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    review   = new(env);
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "rx_backpressure",
        "rx_backpressure_fast",
        "rx_pool_hits",
        "rx_pool_twin_end",
        "rx_late_retry",
        "rx_late_retry_stored",
        "rx_late_retry_steps",
        "rx_late_retry_early",
        "rx_late_retry_contexts",
        "rx_holdoff_race",
        "rx_barrier_skew",
        "rx_barrier_skew_peer",
        "rx_barrier_skew_peer_wide"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_rx_pressure tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "rx_backpressure": backpressure(1'b0);
      "rx_backpressure_fast": backpressure(1'b1);
      "rx_pool_hits": pool_hits(1'b0);
      "rx_pool_twin_end": pool_hits(1'b1);
      "rx_late_retry": late_retry(0);
      "rx_late_retry_stored": late_retry(3);
      "rx_late_retry_steps": late_retry(1);
      "rx_late_retry_early": late_retry(2);
      "rx_late_retry_contexts": late_retry_contexts();
      "rx_holdoff_race": holdoff_race();
      "rx_barrier_skew": barrier_skew(2, 4);
      "rx_barrier_skew_peer": barrier_skew_peer(plusarg("first_p", 5), plusarg("last_p", 10));
      "rx_barrier_skew_peer_wide": barrier_skew_peer(11, 17);
      default: tb_report::fail({"unknown test ", name});
    endcase
    check_rx_port();
  endtask

  // common steps

  function int plusarg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  task start(int rings = 1, int ring_log2 = 6, int cq_log2 = 8);
    review.start(rings, ring_log2, cq_log2);
    delivered_at_start = env.transport.packets_delivered;
    for (int e = 0; e < env.n; e++) begin
      automatic int engine = e;
      fork
        watch_rx(engine);
      join_none
    end
  endtask

  // A beat offered against a low ready must stay offered and unchanged until it is taken.
  // The engine may drop ready in any cycle.
  task watch_rx(int e);
    bit offered = 1'b0;
    bit in_packet = 1'b0;
    line_t data;
    keep_t keep;
    logic last;
    handle_t user;
    forever begin
      @(posedge env.transport.rx_vif[e].clk);
      if (!env.transport.rx_vif[e].rst_n) begin
        offered   = 1'b0;
        in_packet = 1'b0;
        continue;
      end
      if (offered && (env.transport.rx_vif[e].tvalid !== 1'b1 ||
                      env.transport.rx_vif[e].tdata !== data ||
                      env.transport.rx_vif[e].tkeep !== keep ||
                      env.transport.rx_vif[e].tlast !== last ||
                      env.transport.rx_vif[e].tuser !== user)) begin
        rx_withdrawn[e]++;
        if (rx_withdrawn[e] == 1)
          tb_report::fail($sformatf("engine %0d: an RX beat offered against low ready changed", e));
      end
      if (env.transport.rx_vif[e].tvalid === 1'b1 && env.transport.rx_vif[e].tready === 1'b1) begin
        if (!in_packet) rx_headers[e]++;
        in_packet = env.transport.rx_vif[e].tlast !== 1'b1;
      end
      offered = env.transport.rx_vif[e].tvalid === 1'b1 && env.transport.rx_vif[e].tready !== 1'b1;
      data = env.transport.rx_vif[e].tdata;
      keep = env.transport.rx_vif[e].tkeep;
      last = env.transport.rx_vif[e].tlast;
      user = env.transport.rx_vif[e].tuser;
    end
  endtask

  // every packet the transport delivered crossed the port as exactly one header
  function void check_rx_port();
    int unsigned headers = 0;
    for (int e = 0; e < env.n; e++) headers += rx_headers[e];
    if (headers != env.transport.packets_delivered - delivered_at_start)
      tb_report::fail($sformatf(
                      "%0d packet headers taken at the RX ports, %0d packets delivered",
                      headers,
                      env.transport.packets_delivered - delivered_at_start
                      ));
    $display("RXP %0d packets taken at the RX ports, %0d beats withdrawn", headers,
             rx_withdrawn.sum());
  endfunction

  task make_peers(int count);
    while (peers.size() < count) begin
      tb_peer peer = new(cfg, env.transport);
      peers.push_back(peer);
      env.transport.peers.push_back(peer);
      fork
        peer.run();
      join_none
    end
  endtask

  function void peer_defaults(tb_peer peer);
    peer.hold_until = 0;
    peer.early_step.delete();
    peer.release_on.delete();
    peer.refuse.delete();
    peer.refuse_until = 0;
    peer.retry_delay  = 0;
  endfunction

  // A collective of engine 0 against one peer model, keyed for sequence number seq and not
  // yet posted. The peer sends nothing before hold_until, and every step goes then at once.
  function tb_coll peer_prepare(tb_peer peer, tb_comm_cfg cc, int seq, opcode_e opcode, int length,
                                longint unsigned hold_until);
    tb_coll coll;
    peer_defaults(peer);
    coll = env.prepare_coll(cc, opcode, DT_FP32, OP_SUM, length);
    erm_dpi_coll_set_key(coll.model, cc.comm, cc.gen, seq);
    peer.setup(coll.model, cc.peer_rank, 0);
    for (int i = 0; i < peer.count; i++)
    if (peer.outgoing[i] == 0) peer.early_step[int'(peer.hdr[i].step)] = 1'b1;
    peer.hold_until = hold_until;
    return coll;
  endfunction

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

  // every packet the peer released has crossed the RX port
  task wait_released(tb_peer peer, string what);
    longint unsigned start_cycle = tb_cycle;
    for (int i = 0; i < peer.count; i++) begin
      if (peer.outgoing[i] != 0) continue;
      while (!peer.released[i] || peer.released_pkt[i].delivered_cycle == 0) begin
        if (tb_cycle - start_cycle > 20000) begin
          tb_report::fail($sformatf("%s: the peer's packets not taken", what));
          return;
        end
        @(posedge env.ctl.clk);
      end
    end
  endtask

  function int released_count(tb_peer peer);
    int total = 0;
    for (int i = 0; i < peer.count; i++) if (peer.outgoing[i] == 0) total++;
    return total;
  endfunction

  // packets

  // the retry a partner sends back for a data packet of ours
  static function tb_packet retry_for(erm_hdr_t data_hdr, int src, int src_rank);
    tb_packet pkt = new();
    erm_hdr_t hdr = '0;
    hdr.pkt_type = PKT_RETRY;
    hdr.comm = data_hdr.comm;
    hdr.gen = data_hdr.gen;
    hdr.seq = data_hdr.seq;
    hdr.step = data_hdr.step;
    hdr.chunk = data_hdr.chunk;
    hdr.dtype = data_hdr.dtype;
    hdr.op = data_hdr.op;
    hdr.src_rank = rank_t'(src_rank);
    pkt.src = src;
    pkt.set_header(hdr);
    return pkt;
  endfunction

  // a copy with every payload byte inverted, so that a combine of it shows in the result
  static function tb_packet twin_of(tb_packet pkt);
    tb_packet twin = pkt.copy();
    for (int i = 1; i < twin.data.size(); i++) twin.data[i] = ~twin.data[i];
    return twin;
  endfunction

  // header-only packets that engine 0 drops and counts without an answer
  function tb_packet quiet_packet(int src, int index);
    case (index % 3)
      0:
      return review.header_packet(
          src, PKT_DATA, STALE_COMM, (STALE_GEN + 255 - index % 100) % 256, index
      );
      1: return review.header_packet(src, PKT_RETRY, STALE_COMM, STALE_GEN, index);
      default:
      return review.header_packet(
          src, PKT_ABORT, STALE_COMM, (STALE_GEN + 253) % 256, index, 0, 0, 1, int'(ST_PEER_ABORT)
      );
    endcase
  endfunction

  // header-only data for an invalid communicator, answered with a retry that names chunk index
  function tb_packet invalid_packet(int src, int index);
    return review.header_packet(src, PKT_DATA, INVALID_COMM_ID, 5, index % 65536, 1, index % 65536);
  endfunction

  // a communicator on engine 0 alone whose counters take the quiet packets
  task create_stale_comm();
    tb_comm_cfg stale = review.peer_comm(STALE_COMM, 2, 0);
    stale.gen = STALE_GEN;
    env.create_comm(stale);
  endtask

  // transmit log

  function int log_count(int first, int src, int dst, pkt_type_e kind, int comm);
    int total = 0;
    for (int i = first; i < env.transport.tx_log.size(); i++) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src == src && (dst < 0 || pkt.dst == dst) && pkt.hdr.pkt_type == kind &&
          int'(pkt.hdr.comm) == comm)
        total++;
    end
    return total;
  endfunction

  function bit data_of(tb_packet pkt, int src, tb_coll coll);
    return pkt.src == src && pkt.hdr.pkt_type == PKT_DATA &&
        tb_tests_review::same_coll(pkt.hdr, coll);
  endfunction

  // first data packet of a collective from an engine, null when none yet
  function tb_packet first_send(tb_coll coll, int src, int first = 0);
    for (int i = first; i < env.transport.tx_log.size(); i++) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (data_of(pkt, src, coll)) return pkt;
    end
    return null;
  endfunction

  function int resends_of(tb_coll coll, int src, int step, int chunk);
    int total = 0;
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (data_of(
              pkt, src, coll
          ) && pkt.hdr.flags[HDR_FLAG_RESEND] && int'(pkt.hdr.step) == step &&
              int'(pkt.hdr.chunk) == chunk)
        total++;
    end
    return total;
  endfunction

  // receives of one rank in the model's schedule
  function int plan_receives(tb_coll coll, int rank);
    int count = erm_dpi_coll_plan(coll.model, rank);
    int total = 0;
    for (int i = 0; i < count; i++) begin
      bit [143:0] bits;
      int outgoing, peer, slot, pair;
      erm_dpi_plan_pkt(coll.model, i, bits, outgoing, peer, slot, pair);
      if (outgoing == 0) total++;
    end
    return total;
  endfunction

  // Every copy of a collective's data from src that reached dst was refused with a retry,
  // taken for a receive of the schedule, or dropped as a duplicate.
  task check_copies(tb_coll colls[$], int comm, int src, int dst, int unsigned refused,
                    int unsigned duplicates, string what);
    int copies = 0;
    int receives = 0;
    foreach (colls[c]) begin
      receives += plan_receives(colls[c], colls[c].engines[1] == dst ? 1 : 0);
      foreach (env.transport.tx_log[i]) begin
        tb_packet pkt = env.transport.tx_log[i];
        if (data_of(pkt, src, colls[c]) && pkt.dst == dst) begin
          if (pkt.delivered_cycle == 0)
            tb_report::fail($sformatf("%s: a data packet to engine %0d never taken", what, dst));
          copies++;
        end
      end
    end
    $display(
        "RXP %s: engine %0d took %0d copies from engine %0d: %0d refused, %0d received, %0d duplicates",
        what, dst, copies, src, refused, receives, duplicates);
    if (copies != int'(refused) + receives + int'(duplicates))
      tb_report::fail($sformatf(
                      "%s: engine %0d took %0d copies from engine %0d, but refused %0d, received %0d and counted %0d duplicates",
                      what,
                      dst,
                      copies,
                      src,
                      refused,
                      receives,
                      duplicates
                      ));
  endtask

  // An engine resent each of its sends exactly as often as the partner refused it.
  function void check_resend_counts(tb_coll coll, int rank, string what);
    int e = coll.engines[rank];
    int partner = coll.engines[1-rank];
    int retries[longint unsigned];
    int resends[longint unsigned];
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      longint unsigned key = tb_peer::step_key(int'(pkt.hdr.step), int'(pkt.hdr.chunk));
      if (!tb_tests_review::same_coll(pkt.hdr, coll)) continue;
      if (pkt.src == partner && pkt.hdr.pkt_type == PKT_RETRY) begin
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
                        "%s: engine %0d sent %0d resends of step %0d chunk %0d after %0d retries",
                        what,
                        e,
                        resent,
                        key >> 32,
                        key[31:0],
                        retries[key]
                        ));
    end
    foreach (resends[key])
    if (!retries.exists(key))
      tb_report::fail(
          $sformatf(
          "%s: engine %0d resent step %0d chunk %0d without a retry", what, e, key >> 32, key[31:0]
          ));
  endfunction

  task wait_quiet(int unsigned limit);
    longint unsigned start_cycle = tb_cycle;
    while (env.transport.in_flight() != 0 && tb_cycle - start_cycle < limit) @(posedge env.ctl.clk);
    if (env.transport.in_flight() != 0)
      tb_report::fail(
          $sformatf(
          "%0d packets still in the transport after %0d cycles", env.transport.in_flight(), limit));
  endtask

  task counters(int e, int comm, output int unsigned values[12]);
    for (int i = 0; i < 12; i++) review.count(e, comm, cnt_idx_e'(i), values[i]);
  endtask

  task expect_free(int e, string later);
    bit [31:0] value;
    longint unsigned start_cycle = tb_cycle;
    do
      env.sw[e].reg_read(tb_tests_errors::REG_FREE_COUNT, value);
    while (value != FREE_ALL && tb_cycle - start_cycle < 5000);
    if (value != FREE_ALL)
      tb_report::fail($sformatf(
                      "engine %0d FREE_COUNT %08h %s, expected %08h", e, value, later, FREE_ALL));
  endtask

  // rx_backpressure

  // Engines 0 and 1 share communicator 1 with quota 0 on both. Engine 0 alone also holds
  // communicator 3, whose counters take the packets that need no answer. The slow variant
  // holds TX and lets resends pile up behind a long holdoff, and the fast one resends at
  // once into a stalling TX.
  task backpressure(bit fast);
    tb_comm_cfg  cc;
    int unsigned malformed[2];
    if (!review.need_engines(2)) return;
    start();
    env.sb.allow_unknown_packets = 1'b1;
    cc = env.make_comm(1, 2);
    cc.chunk_code = 0;
    cc.window = 4;
    cc.quota = 0;
    cc.gen = 7;
    env.create_comm(cc);
    create_stale_comm();
    env.allreduce(cc, 256);
    for (int e = 0; e < 2; e++) review.count(e, 0, CNT_MALFORMED, malformed[e]);

    if (fast) begin
      retry_round(cc, 1, 2, 60, 20, 300, 24);
    end else begin
      quiet_while_held(240);
      control_queue_full(cc, 400);
      retry_round(cc, 0, 600, 0, 100, 2500, 40);
    end

    for (int e = 0; e < 2; e++) begin
      int unsigned now;
      review.count(e, 0, CNT_MALFORMED, now);
      if (now != malformed[e])
        tb_report::fail($sformatf("engine %0d counted %0d malformed packets", e, now - malformed[e]
                        ));
      expect_free(e, "after the rounds");
      env.check_idle(e);
    end
  endtask

  // With engine 0's TX held, headers that need no answer must still be taken on consecutive
  // cycles, because RX never waits for the transport to take a packet.
  task quiet_while_held(int count);
    tb_packet flood[$];
    int unsigned stale_before, stale_after;
    int gaps = 0;
    int log_start = env.transport.tx_log.size();
    review.count(0, STALE_COMM, CNT_STALE_DROP, stale_before);
    env.transport.tx_hold[0] = 1'b1;
    review.idle(20);
    for (int i = 0; i < count; i++) flood.push_back(quiet_packet(PEER_BASE + 1, i));
    foreach (flood[i]) env.transport.inject(flood[i], 0, 20);
    review.wait_delivered(flood[$], 5000);
    for (int i = 1; i < flood.size(); i++)
      if (flood[i].header_cycle != flood[i-1].header_cycle + 1) gaps++;
    $display("RXP %0d quiet headers in %0d cycles with TX held", flood.size(),
             flood[$].header_cycle - flood[0].header_cycle + 1);
    if (gaps != 0)
      tb_report::fail($sformatf("RX paused %0d times for headers that need no answer", gaps));
    env.transport.tx_hold[0] = 1'b0;
    review.idle(300);
    review.count(0, STALE_COMM, CNT_STALE_DROP, stale_after);
    if (stale_after - stale_before != count)
      tb_report::fail($sformatf(
                      "STALE_DROP rose by %0d, expected %0d", stale_after - stale_before, count));
    if (env.transport.tx_log.size() != log_start)
      tb_report::fail($sformatf(
                      "%0d packets answered headers that need no answer",
                      env.transport.tx_log.size() - log_start
                      ));
  endtask

  // Data for an invalid communicator and data of a finished collective arrive while engine
  // 0's TX is held, and each wants a control packet on TX. RX must stop once the control
  // queue is full, and after the release every packet gets exactly one answer.
  task control_queue_full(tb_comm_cfg cc, int count);
    tb_packet flood[$];
    bit answered[int];
    int unsigned invalid_before, invalid_after, seq_before, seq_after;
    int unsigned stall_before, stall_held;
    int expect_aborts = 0;
    int aborts = 0;
    int retries = 0;
    int taken_held = 0;
    longint unsigned release_cycle;
    longint unsigned last_answer = 0;
    int log_start = env.transport.tx_log.size();
    review.count(0, 0, CNT_INVALID_COMM, invalid_before);
    review.count(0, cc.comm, CNT_SEQ_DROP, seq_before);
    stall_before = env.transport.rx_stall_cycles[0];
    env.transport.tx_hold[0] = 1'b1;
    for (int i = 0; i < count; i++) begin
      if (i % 4 == 3) begin
        flood.push_back(review.header_packet(PEER_BASE + 2, PKT_DATA, cc.comm, cc.gen, 0, 1, i));
        expect_aborts++;
      end else begin
        flood.push_back(invalid_packet(PEER_BASE + 2, i));
      end
    end
    foreach (flood[i]) env.transport.inject(flood[i], 0, 20);
    review.idle(count + 400);
    foreach (flood[i]) if (flood[i].header_cycle != 0) taken_held++;
    stall_held = env.transport.rx_stall_cycles[0] - stall_before;
    $display("RXP control queue: %0d of %0d packets taken with TX held, RX stalled %0d cycles",
             taken_held, count, stall_held);
    if (stall_held == 0 || taken_held == count)
      tb_report::fail($sformatf(
                      "RX took %0d of %0d packets that want answers with TX held, and never stalled",
                      taken_held,
                      count
                      ));
    release_cycle = tb_cycle;
    env.transport.tx_hold[0] = 1'b0;
    review.wait_delivered(flood[$], 20000);
    review.idle(500);

    for (int i = log_start; i < env.transport.tx_log.size(); i++) begin
      tb_packet pkt = env.transport.tx_log[i];
      erm_hdr_t hdr = pkt.hdr;
      if (pkt.src != 0) continue;
      if (pkt.dst != PEER_BASE + 2) begin
        tb_report::fail($sformatf("answer on the wrong handle: %s", hdr_string(hdr)));
        continue;
      end
      if (pkt.last_tx_cycle > last_answer) last_answer = pkt.last_tx_cycle;
      if (hdr.pkt_type == PKT_RETRY && int'(hdr.comm) == INVALID_COMM_ID) begin
        retries++;
        if (answered.exists(int'(hdr.chunk)))
          tb_report::fail($sformatf("two retries for chunk %0d", hdr.chunk));
        answered[int'(hdr.chunk)] = 1'b1;
        if (hdr.seq != hdr.chunk || hdr.step != 1 || hdr.gen != 5 || hdr.src_rank != 0)
          tb_report::fail($sformatf("retry for invalid-communicator data: %s", hdr_string(hdr)));
      end else if (hdr.pkt_type == PKT_ABORT && int'(hdr.comm) == cc.comm) begin
        aborts++;
        if (hdr.seq != 0 || hdr.gen != gen_t'(cc.gen) || hdr.reason != 8'(ST_PEER_ABORT))
          tb_report::fail($sformatf("answer to finished data: %s", hdr_string(hdr)));
      end else begin
        tb_report::fail($sformatf("unexpected answer: %s", hdr_string(hdr)));
      end
    end
    $display("RXP control queue: %0d retries and %0d aborts, the last %0d cycles after the release",
             retries, aborts, last_answer - release_cycle);
    if (retries != count - expect_aborts || aborts != expect_aborts)
      tb_report::fail($sformatf(
                      "%0d retries and %0d aborts for %0d and %0d packets",
                      retries,
                      aborts,
                      count - expect_aborts,
                      expect_aborts
                      ));
    review.count(0, 0, CNT_INVALID_COMM, invalid_after);
    review.count(0, cc.comm, CNT_SEQ_DROP, seq_after);
    if (invalid_after - invalid_before != count - expect_aborts ||
        seq_after - seq_before != expect_aborts)
      tb_report::fail($sformatf(
                      "INVALID_COMM rose by %0d and SEQ_DROP by %0d, expected %0d and %0d",
                      invalid_after - invalid_before,
                      seq_after - seq_before,
                      count - expect_aborts,
                      expect_aborts
                      ));
  endtask

  // Engine 0 posts a batch of count collectives that engine 1 posts late, so with quota 0
  // every send of engine 0 is refused and resent until then, and the resends queue behind
  // the holdoff. Quiet headers and data for an invalid communicator keep coming in
  // meanwhile, one every one to six cycles, and with tx_stall set the TX ports take a beat in
  // only some cycles.
  task retry_round(tb_comm_cfg cc, int round, int holdoff, int unsigned tx_stall, int latency,
                   int late, int count);
    tb_coll colls[$];
    int unsigned prior[2][12], later[2][12];
    int unsigned invalid_before, invalid_after, stale_before, stale_after;
    int log_start = env.transport.tx_log.size();
    int flood_count = 0;
    int invalid_count = 0;
    int unsigned stall_before = env.transport.rx_stall_cycles[0];
    bit flooding = 1'b1;
    string what = $sformatf("round %0d", round);
    cfg.transport_latency = latency;
    review.set_all(REG_RETRY_HOLDOFF, holdoff);
    for (int e = 0; e < 2; e++) counters(e, cc.comm, prior[e]);
    review.count(0, 0, CNT_INVALID_COMM, invalid_before);
    review.count(0, STALE_COMM, CNT_STALE_DROP, stale_before);
    env.transport.tx_stall[0] = tx_stall;
    env.transport.tx_stall[1] = tx_stall / 2;

    fork
      while (flooding) begin
        tb_packet pkt;
        if (flood_count % 3 == 0) begin
          pkt = invalid_packet(PEER_BASE + 3, 4096 * (round + 1) + flood_count);
          invalid_count++;
        end else begin
          pkt = quiet_packet(PEER_BASE + 3, flood_count);
        end
        env.transport.inject(pkt, 0, 1);
        flood_count++;
        review.idle($urandom_range(1, 6));
      end
    join_none

    for (int i = 0; i < count; i++) begin
      int kind = (i + round) % 4;
      int length = kind == 1 ? 128 : kind == 2 ? 4 * $urandom_range(64, 250) : 3 * 1024 + 100;
      tb_coll coll = env.prepare_coll(
          cc, kind == 0 ? OPC_BARRIER : OPC_ALLREDUCE, DT_FP32, OP_SUM, length
      );
      env.post_member(cc, coll, 0);
      colls.push_back(coll);
    end
    review.idle(late);
    foreach (colls[i]) begin
      env.post_member(cc, colls[i], 1);
      review.idle($urandom_range(0, 2 * latency));
    end
    env.wait_all(60000);
    flooding = 1'b0;
    env.transport.tx_stall[0] = 0;
    env.transport.tx_stall[1] = 0;
    wait_quiet(20000);
    review.idle(200);

    for (int e = 0; e < 2; e++) counters(e, cc.comm, later[e]);
    $display("RXP %s: engine 0 RX stalled %0d cycles", what,
             env.transport.rx_stall_cycles[0] - stall_before);
    for (int e = 0; e < 2; e++) begin
      int other = 1 - e;
      int unsigned sent = later[e][CNT_RETRY_SENT] - prior[e][CNT_RETRY_SENT];
      int unsigned rcvd = later[other][CNT_RETRY_RCVD] - prior[other][CNT_RETRY_RCVD];
      int unsigned full = later[e][CNT_POOL_FULL] - prior[e][CNT_POOL_FULL];
      int logged = log_count(log_start, e, other, PKT_RETRY, cc.comm);
      $display("RXP %s: engine %0d refused %0d packets", what, e, logged);
      if (sent != logged || rcvd != logged || full != logged)
        tb_report::fail($sformatf(
                        "%s: engine %0d sent %0d retries, but RETRY_SENT rose by %0d, POOL_FULL by %0d and the partner's RETRY_RCVD by %0d",
                        what,
                        e,
                        logged,
                        sent,
                        full,
                        rcvd
                        ));
      if (later[e][CNT_POOL_ADMIT] != prior[e][CNT_POOL_ADMIT] ||
          later[e][CNT_DUPLICATE] != prior[e][CNT_DUPLICATE] ||
          later[e][CNT_SEQ_DROP] != prior[e][CNT_SEQ_DROP])
        tb_report::fail($sformatf(
                        "%s: engine %0d POOL_ADMIT, DUPLICATE and SEQ_DROP rose by %0d, %0d and %0d with quota 0",
                        what,
                        e,
                        later[e][CNT_POOL_ADMIT] - prior[e][CNT_POOL_ADMIT],
                        later[e][CNT_DUPLICATE] - prior[e][CNT_DUPLICATE],
                        later[e][CNT_SEQ_DROP] - prior[e][CNT_SEQ_DROP]
                        ));
      if (later[e][CNT_COMPLETION] - prior[e][CNT_COMPLETION] != count)
        tb_report::fail($sformatf(
                        "%s: engine %0d COMPLETION rose by %0d, expected %0d",
                        what,
                        e,
                        later[e][CNT_COMPLETION] - prior[e][CNT_COMPLETION],
                        count
                        ));
      check_copies(colls, cc.comm, other, e, sent,
                   later[e][CNT_DUPLICATE] - prior[e][CNT_DUPLICATE], what);
    end
    foreach (colls[c]) begin
      for (int rank = 0; rank < 2; rank++) begin
        check_resend_counts(colls[c], rank, what);
        review.check_stamp(colls[c], rank);
        review.check_release(colls[c], rank);
      end
    end

    // every made-up packet reached engine 0 and was counted once
    review.count(0, 0, CNT_INVALID_COMM, invalid_after);
    review.count(0, STALE_COMM, CNT_STALE_DROP, stale_after);
    $display("RXP %s: %0d made-up packets, %0d for an invalid communicator", what, flood_count,
             invalid_count);
    if (invalid_after - invalid_before != invalid_count ||
        stale_after - stale_before != flood_count - invalid_count)
      tb_report::fail($sformatf(
                      "%s: INVALID_COMM rose by %0d and STALE_DROP by %0d, expected %0d and %0d",
                      what,
                      invalid_after - invalid_before,
                      stale_after - stale_before,
                      invalid_count,
                      flood_count - invalid_count
                      ));
    if (log_count(log_start, 0, PEER_BASE + 3, PKT_RETRY, INVALID_COMM_ID) != invalid_count)
      tb_report::fail($sformatf(
                      "%s: %0d retries for %0d packets of an invalid communicator",
                      what,
                      log_count(
                          log_start, 0, PEER_BASE + 3, PKT_RETRY, INVALID_COMM_ID
                      ),
                      invalid_count
                      ));
  endtask

  // rx_pool_hits

  // Engine 0 at rank 0 of two (2 KiB chunks), rank 1 of four, rank 0 of three and rank 4 of
  // five, with the whole pool as quota, against one peer model per collective. With at_end
  // only the twins that meet the end of a collective at rank 0 of two are swept.
  task pool_hits(bit at_end);
    tb_comm_cfg comms[$];
    int ranks[4] = '{0, 1, 0, 4};
    int sizes[4] = '{2, 4, 3, 5};
    start();
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    make_peers(12);
    create_stale_comm();
    for (int c = 0; c < 4; c++) begin
      tb_comm_cfg cc = review.peer_comm(20 + c, sizes[c], ranks[c]);
      cc.chunk_code = c == 0 ? 1 : 0;
      cc.window = 4;
      cc.quota = 64;
      cc.gen = 11 + c;
      env.create_comm(cc);
      comms.push_back(cc);
      seq_next[cc.comm] = 0;
    end
    if (at_end) begin
      twin_sweep(comms[0], seq_next, OPC_ALLREDUCE, 2048, 1'b1, 86, 104, 1);
      twin_sweep(comms[0], seq_next, OPC_ALLREDUCE, 1024, 1'b1, 66, 84, 1);
    end else begin
      back_to_back(comms, seq_next);
      twin_sweep(comms[0], seq_next, OPC_ALLREDUCE, 2048, 1'b0, -12, 12, 3);
      twin_sweep(comms[0], seq_next, OPC_BARRIER, 0, 1'b0, -6, 2, 2);
      twin_sweep(comms[0], seq_next, OPC_BARRIER, 0, 1'b0, 4, 18, 1);
    end
    expect_free(0, "after the pool hits");
    env.check_idle(0);
  endtask

  // Twelve collectives on the four communicators, every packet of their peers stored before
  // our doorbells, are posted back to back while quiet headers arrive in every cycle. A twin
  // of each collective's first stored packet, its payload inverted, lands at a time swept
  // over the posts, so some come while the original is being taken. Each twin must be
  // dropped once, as a duplicate, or as data of a finished collective once its context is
  // gone, and never combined.
  task back_to_back(tb_comm_cfg comms[$], ref int seq_next[int]);
    tb_coll colls[$];
    tb_expect list[$];
    tb_packet twins[$];
    int owner[$];
    int seqs[$];
    int stored[4] = '{0, 0, 0, 0};
    int count[4] = '{0, 0, 0, 0};
    int unsigned prior[4][12], later[4][12];
    int unsigned stale_before, stale_after;
    int quiet = 0;
    bit flooding = 1'b1;
    for (int c = 0; c < 4; c++) counters(0, comms[c].comm, prior[c]);
    review.count(0, STALE_COMM, CNT_STALE_DROP, stale_before);

    for (int i = 0; i < 12; i++) begin
      int c = i % 4;
      tb_comm_cfg cc = comms[c];
      opcode_e opcode = i % 3 == 2 ? OPC_BARRIER : OPC_ALLREDUCE;
      tb_coll coll = peer_prepare(peers[i], cc, seq_next[cc.comm], opcode, 256 * (1 + i % 8), 0);
      seqs.push_back(seq_next[cc.comm]);
      seq_next[cc.comm]++;
      colls.push_back(coll);
      owner.push_back(c);
      stored[c] += released_count(peers[i]);
      count[c]++;
    end
    foreach (colls[i]) wait_released(peers[i], $sformatf("collective %0d", i));
    for (int c = 0; c < 4; c++) begin
      int unsigned admitted;
      review.count(0, comms[c].comm, CNT_POOL_ADMIT, admitted);
      if (admitted - prior[c][CNT_POOL_ADMIT] != stored[c])
        tb_report::fail($sformatf(
                        "comm %0d: %0d packets stored ahead of the doorbells, expected %0d",
                        comms[c].comm,
                        admitted - prior[c][CNT_POOL_ADMIT],
                        stored[c]
                        ));
    end

    fork
      while (flooding) begin
        env.transport.inject(quiet_packet(PEER_BASE + 12, quiet), 0, 1);
        quiet++;
        @(posedge env.ctl.clk);
      end
    join_none
    foreach (colls[i]) begin
      int first = -1;
      for (int k = 0; k < peers[i].count && first < 0; k++)
      if (peers[i].outgoing[k] == 0) first = k;
      twins.push_back(twin_of(peers[i].released_pkt[first]));
      env.transport.inject(twins[i], 0, 2 * cfg.read_latency + 40 * i);
    end
    foreach (colls[i]) begin
      peer_post(comms[owner[i]], colls[i], seqs[i]);
      list.push_back(colls[i].expects[comms[owner[i]].peer_rank]);
    end
    env.wait_expects(list, 40000);
    foreach (twins[i]) review.wait_delivered(twins[i], 20000);
    flooding = 1'b0;
    wait_quiet(5000);
    review.idle(200);

    foreach (colls[i]) begin
      tb_packet ours = first_send(colls[i], 0);
      peer_done(peers[i], $sformatf("collective %0d", i));
      $display("RXP back to back: collective %0d twin in %0d cycles from our first send", i,
               ours == null ? 0 : longint'(twins[i].header_cycle) - longint'(ours.sent_cycle));
    end
    for (int c = 0; c < 4; c++) begin
      counters(0, comms[c].comm, later[c]);
      if (later[c][CNT_POOL_ADMIT] - prior[c][CNT_POOL_ADMIT] != stored[c] ||
          later[c][CNT_RETRY_SENT] != prior[c][CNT_RETRY_SENT] ||
          later[c][CNT_COMPLETION] - prior[c][CNT_COMPLETION] != count[c])
        tb_report::fail($sformatf(
                        "comm %0d: POOL_ADMIT rose by %0d, RETRY_SENT by %0d and COMPLETION by %0d, expected %0d, 0 and %0d",
                        comms[c].comm,
                        later[c][CNT_POOL_ADMIT] - prior[c][CNT_POOL_ADMIT],
                        later[c][CNT_RETRY_SENT] - prior[c][CNT_RETRY_SENT],
                        later[c][CNT_COMPLETION] - prior[c][CNT_COMPLETION],
                        stored[c],
                        count[c]
                        ));
      if (later[c][CNT_DUPLICATE] - prior[c][CNT_DUPLICATE] +
          later[c][CNT_SEQ_DROP] - prior[c][CNT_SEQ_DROP] != count[c])
        tb_report::fail($sformatf(
                        "comm %0d: DUPLICATE rose by %0d and SEQ_DROP by %0d for %0d twins",
                        comms[c].comm,
                        later[c][CNT_DUPLICATE] - prior[c][CNT_DUPLICATE],
                        later[c][CNT_SEQ_DROP] - prior[c][CNT_SEQ_DROP],
                        count[c]
                        ));
      $display("RXP back to back: comm %0d, %0d stored, twins %0d duplicates and %0d late",
               comms[c].comm, stored[c], later[c][CNT_DUPLICATE] - prior[c][CNT_DUPLICATE],
               later[c][CNT_SEQ_DROP] - prior[c][CNT_SEQ_DROP]);
    end
    review.count(0, STALE_COMM, CNT_STALE_DROP, stale_after);
    if (stale_after - stale_before != quiet)
      tb_report::fail(
          $sformatf(
          "STALE_DROP rose by %0d for %0d quiet headers", stale_after - stale_before, quiet));
  endtask

  // One collective at a time on communicator cc, its peer's packets stored ahead. A first run
  // finds how long after our doorbell the stored packet is taken, seen as our own send of the
  // pair, and every later run lands a twin at one offset from that cycle, together with a
  // quiet header on another connection. With at_end the offsets reach the cycles in which
  // the collective ends.
  task twin_sweep(tb_comm_cfg cc, ref int seq_next[int], input opcode_e opcode, input int length,
                  input bit at_end, input int first_offset, input int last_offset,
                  input int stride);
    int calibration = -1;
    int duplicates = 0;
    int late = 0;
    for (int offset = first_offset; offset <= last_offset; offset += stride) begin
      tb_coll   coll;
      tb_packet twin = null;
      tb_packet ours;
      int unsigned prior[12], later[12];
      longint unsigned doorbell;
      bit calibrating = calibration < 0;
      int seq = seq_next[cc.comm];
      string where = $sformatf(
          "twin sweep %s%s offset %0d",
          opcode == OPC_BARRIER ? "barrier" : "allreduce",
          at_end ? " at the end" : "",
          offset
      );
      int log_start = env.transport.tx_log.size();
      seq_next[cc.comm]++;
      counters(0, cc.comm, prior);
      coll = peer_prepare(peers[0], cc, seq, opcode, length, 0);
      wait_released(peers[0], where);
      peer_post(cc, coll, seq);
      doorbell = tb_cycle;
      if (!calibrating) begin
        for (int k = 0; k < peers[0].count && twin == null; k++)
        if (peers[0].outgoing[k] == 0) twin = twin_of(peers[0].released_pkt[k]);
        env.transport.inject(twin, 0, calibration + offset);
        env.transport.inject(quiet_packet(PEER_BASE + 12, offset + 100), 0, calibration + offset);
      end
      env.wait_expects('{coll.expects[cc.peer_rank]}, 20000);
      if (twin != null) review.wait_delivered(twin, 20000);
      review.idle(100);
      ours = first_send(coll, 0);
      peer_done(peers[0], where);
      counters(0, cc.comm, later);
      if (later[CNT_POOL_ADMIT] - prior[CNT_POOL_ADMIT] != 1)
        tb_report::fail($sformatf(
                        "%s: POOL_ADMIT rose by %0d, expected 1",
                        where,
                        later[CNT_POOL_ADMIT] - prior[CNT_POOL_ADMIT]
                        ));
      if (ours == null) begin
        tb_report::fail($sformatf("%s: no send of ours", where));
        return;
      end
      if (calibrating) begin
        calibration = int'(ours.sent_cycle - doorbell);
        offset -= stride;
        continue;
      end
      duplicates += later[CNT_DUPLICATE] - prior[CNT_DUPLICATE];
      late += later[CNT_SEQ_DROP] - prior[CNT_SEQ_DROP];
      if (later[CNT_DUPLICATE] - prior[CNT_DUPLICATE] + later[CNT_SEQ_DROP] -
          prior[CNT_SEQ_DROP] != 1) begin
        string rises = "";
        for (int i = 0; i < 12; i++) rises = {rises, $sformatf(" %0d", later[i] - prior[i])};
        tb_report::fail($sformatf(
                        "%s: DUPLICATE rose by %0d and SEQ_DROP by %0d for one twin (counters 0 to 11 rose by%s, %0d aborts sent)",
                        where,
                        later[CNT_DUPLICATE] - prior[CNT_DUPLICATE],
                        later[CNT_SEQ_DROP] - prior[CNT_SEQ_DROP],
                        rises,
                        log_count(
                            log_start, 0, twin.src, PKT_ABORT, cc.comm
                        )
                        ));
      end
      $display(
          "RXP %s: twin header %0d cycles from our send and %0d from the completion write", where,
          longint'(twin.header_cycle) - longint'(ours.sent_cycle),
          env.mem[0].cpl_write_cycle.exists(coll.expects[cc.peer_rank].tag
          ) ? longint'(twin.header_cycle) - longint'(env.mem[0].cpl_write_cycle[coll.expects[cc.peer_rank].tag]) : 0);
    end
    $display("RXP twin sweep %s%s: %0d cycles from the doorbell, %0d duplicates and %0d late",
             opcode == OPC_BARRIER ? "barrier" : "allreduce", at_end ? " at the end" : "",
             calibration, duplicates, late);
  endtask

  // rx_late_retry, rx_late_retry_stored, rx_late_retry_steps, rx_late_retry_early

  // Engine 0 against the peer model, one allreduce at a time. A retry for one of our sends
  // lands at a swept offset from the end of the collective's last receive, or from our own
  // send of the pair when the partner's chunk was stored ahead. The first two tests do this
  // at rank 0 of two, the third on the pairs of later steps (a fold rank's fold send with its
  // post-fold receive, step 2 of recursive doubling), and the fourth on an early step-0 send
  // of halving-doubling against the chunk's last allgather receive.
  task late_retry(int kind);
    int offsets[$];
    start();
    env.sb.check_packets  = 1'b0;
    env.peer.resend_delay = 0;
    env.sw[0].reg_write(REG_RETRY_HOLDOFF, 4);
    env.mem[0].log_reads = 1'b1;

    // Offsets run from ahead of the last receive's header to past the completion, one or two
    // cycles apart where the outcome changed on this tree and sparser elsewhere.
    case (kind)
      0, 3: begin
        tb_comm_cfg pair = review.peer_comm(30, 2, 0);
        env.create_comm(pair);
        if (kind == 0) begin
          spaced('{-4, -1, 1, 1, 14, 1, 20, 40, 10, 42, 80, 2, 100, 100, 1}, offsets);
          retry_sweep(pair, 512, offsets, -1, 1'b0, "p=2 rank 0");
        end else begin
          spaced('{-4, -1, 1, 1, 14, 1, 20, 50, 10, 52, 72, 1, 100, 100, 1}, offsets);
          retry_sweep(pair, 512, offsets, -1, 1'b1, "p=2 rank 0, partner chunk stored ahead");
        end
      end
      1: begin
        tb_comm_cfg fold = review.peer_comm(31, 3, 1);
        tb_comm_cfg doubling = review.peer_comm(32, 4, 0);
        env.create_comm(fold);
        env.create_comm(doubling);
        spaced('{-3, 9, 6, 12, 36, 2, 50, 72, 2, 180, 180, 1}, offsets);
        retry_sweep(fold, 512, offsets, -1, 1'b0, "p=3 rank 1, fold send and post-fold receive");
        spaced('{-3, 12, 1, 20, 50, 15, 60, 80, 2, 180, 180, 1}, offsets);
        retry_sweep(doubling, 256, offsets, -1, 1'b0, "p=4 rank 0, step 2");
      end
      default: begin
        tb_comm_cfg halving = review.peer_comm(33, 4, 0);
        halving.hd_threshold = 0;
        env.create_comm(halving);
        spaced('{-3, 37, 10, 42, 70, 2, 90, 180, 90}, offsets);
        retry_sweep(halving, 1024, offsets, 1, 1'b0, "p=4 rank 0, early step-0 send");
      end
    endcase
    env.check_idle(0);
  endtask

  // Offsets from triples of first, last and stride.
  function void spaced(int ranges[$], ref int offsets[$]);
    offsets.delete();
    for (int r = 0; r + 2 < ranges.size(); r += 3)
    for (int offset = ranges[r]; offset <= ranges[r+1]; offset += ranges[r+2])
    offsets.push_back(offset);
  endfunction

  // Sweeps one case and checks that it reached a resend on one side and a dropped retry of
  // a finished collective on the other.
  task retry_sweep(tb_comm_cfg cc, int length, int offsets[$], int target_step, bit stored,
                   string what);
    int tally[3] = '{0, 0, 0};
    int calibration = -1;
    if (stored) retry_once(cc, length, 0, target_step, stored, calibration, what, tally);
    foreach (offsets[i])
      retry_once(cc, length, offsets[i], target_step, stored, calibration, what, tally);
    $display("RXP late retry %s: %0d resent, %0d counted without a resend, %0d dropped as stale",
             what, tally[RESENT], tally[COUNTED], tally[STALE]);
    if (tally[STALE] == 0 || (!stored && tally[RESENT] == 0))
      tb_report::fail($sformatf(
                      "late retry %s: the sweep did not cross the end of the collective", what));
  endtask

  // Our send whose pair the retry names: the given step, or the pair of the last receive.
  function int retry_target(tb_peer peer, int last, int target_step);
    longint unsigned same_pair = tb_peer::step_key(int'(peer.hdr[last].step), peer.pair[last]);
    if (target_step >= 0) begin
      for (int i = 0; i < peer.count; i++)
      if (peer.outgoing[i] != 0 && int'(peer.hdr[i].step) == target_step) return i;
      return -1;
    end
    if (peer.out_index.exists(same_pair)) return peer.out_index[same_pair];
    if (peer.out_index.exists(tb_peer::step_key(0, peer.pair[last])))
      return peer.out_index[tb_peer::step_key(0, peer.pair[last])];
    return -1;
  endfunction

  // our send of the receive's pair is out, or the receive has no send in its pair
  task wait_pair_sent(tb_peer peer, int index, string where);
    longint unsigned same_pair = tb_peer::step_key(int'(peer.hdr[index].step), peer.pair[index]);
    longint unsigned start_cycle = tb_cycle;
    int own = -1;
    if (peer.out_index.exists(same_pair)) own = peer.out_index[same_pair];
    else if (peer.hdr[index].step == STEP_POSTFOLD && peer.out_index.exists(
            tb_peer::step_key(0, peer.pair[index])
        ))
      own = peer.out_index[tb_peer::step_key(0, peer.pair[index])];
    if (own < 0) return;
    while (peer.seen[own] == 0) begin
      if (tb_cycle - start_cycle > 20000) begin
        tb_report::fail(
            $sformatf(
            "%s: our step %0d chunk %0d never sent", where, peer.hdr[own].step, peer.hdr[own].chunk
            ));
        return;
      end
      @(posedge env.ctl.clk);
    end
  endtask

  // One collective with one retry. A negative offset puts the retry ahead of the last
  // receive's header, on the same connection, and a positive one after its last beat. With
  // stored set, the partner's chunk is in the pool before our doorbell and the offset counts
  // from the cycle in which the calibration run, offset 0, sent our chunk.
  task retry_once(tb_comm_cfg cc, int length, int offset, int target_step, bit stored,
                  inout int calibration, input string what, ref int tally[3]);
    tb_peer peer = env.peer;
    tb_coll coll;
    tb_packet last_in;
    tb_packet retry = null;
    tb_packet ours;
    int last = -1;
    int target;
    int seq;
    int resends;
    int unsigned rcvd_before, stale_before, rcvd_after, stale_after;
    longint unsigned doorbell;
    longint unsigned written;
    bit calibrating = stored && calibration < 0;
    string where = $sformatf("late retry %s offset %0d", what, offset);
    review.count(0, cc.comm, CNT_RETRY_RCVD, rcvd_before);
    review.count(0, cc.comm, CNT_STALE_DROP, stale_before);
    peer_defaults(peer);
    peer.hold_until = '1;
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
    if (!seq_next.exists(cc.comm)) seq_next[cc.comm] = 0;
    seq = seq_next[cc.comm];
    seq_next[cc.comm]++;
    erm_dpi_coll_set_key(coll.model, cc.comm, cc.gen, seq);
    peer.setup(coll.model, cc.peer_rank, 0);
    for (int i = 0; i < peer.count; i++) if (peer.outgoing[i] == 0) last = i;
    target = retry_target(peer, last, target_step);
    if (target < 0 || peer.slot[target] != peer.slot[last]) begin
      tb_report::fail($sformatf("testbench: %s has no send to retry on the last connection", what));
      return;
    end
    last_in = peer.make_packet(last, 1'b0);
    if (!calibrating) retry = retry_for(peer.hdr[target], last_in.src, peer.partner[target]);

    if (stored) begin
      transport_send(last_in, 1);
      review.wait_delivered(last_in, 20000);
    end
    peer_post(cc, coll, seq);
    doorbell = tb_cycle;

    if (stored) begin
      if (retry != null) transport_send(retry, calibration + offset);
    end else begin
      for (int i = 0; i < peer.count; i++) begin
        if (peer.outgoing[i] != 0) continue;
        wait_pair_sent(peer, i, where);
        if (i == last) break;
        transport_send(peer.make_packet(i, 1'b0), 1);
      end
      if (offset < 0) begin
        transport_send(retry, 40 + offset);
        transport_send(last_in, 40);
      end else begin
        transport_send(last_in, 40);
        transport_send(retry, 40 + last_in.data.size() - 1 + offset);
      end
    end
    env.wait_expects('{coll.expects[cc.peer_rank]}, 20000);
    if (retry != null) review.wait_delivered(retry, 20000);
    review.idle(150);

    ours = first_send(coll, 0);
    if (calibrating) begin
      if (ours != null) calibration = int'(ours.sent_cycle - doorbell);
      $display("RXP late retry %s: our send %0d cycles after the doorbell", what, calibration);
      finish_peer(peer, where);
      return;
    end
    review.count(0, cc.comm, CNT_RETRY_RCVD, rcvd_after);
    review.count(0, cc.comm, CNT_STALE_DROP, stale_after);
    resends = resends_of(coll, 0, int'(peer.hdr[target].step), int'(peer.hdr[target].chunk));
    written = env.mem[0].cpl_write_cycle.exists(coll.expects[cc.peer_rank].tag) ?
        env.mem[0].cpl_write_cycle[coll.expects[cc.peer_rank].tag] : 0;
    $display(
        "RXP %s: retry in %0d cycles from the last receive's header, %0d from our send, %0d from the completion write: %0d resends, RETRY_RCVD +%0d, STALE_DROP +%0d",
        where, longint'(retry.header_cycle) - longint'(last_in.header_cycle),
        ours == null ? 0 : longint'(retry.header_cycle) - longint'(ours.sent_cycle),
        longint'(retry.header_cycle) - longint'(written), resends, rcvd_after - rcvd_before,
        stale_after - stale_before);
    if (rcvd_after - rcvd_before + stale_after - stale_before != 1 || resends > 1 ||
        resends > int'(rcvd_after - rcvd_before))
      tb_report::fail($sformatf(
                      "%s: %0d resends, RETRY_RCVD rose by %0d and STALE_DROP by %0d for one retry",
                      where,
                      resends,
                      rcvd_after - rcvd_before,
                      stale_after - stale_before
                      ));
    if (!stored && retry.header_cycle < last_in.header_cycle && resends != 1)
      tb_report::fail($sformatf(
                      "%s: a retry ahead of the pair's last receive got %0d resends", where, resends
                      ));
    if (written != 0 && retry.header_cycle > written && stale_after - stale_before != 1)
      tb_report::fail($sformatf(
                      "%s: a retry after the completion write was not dropped as stale", where));
    review.check_release(coll, cc.peer_rank);
    if (resends == 1) tally[RESENT]++;
    else if (rcvd_after != rcvd_before) tally[COUNTED]++;
    else tally[STALE]++;
    finish_peer(peer, where);
  endtask

  task transport_send(tb_packet pkt, int unsigned delay);
    env.transport.inject(pkt, 0, delay);
  endtask

  function void finish_peer(tb_peer peer, string where);
    if (peer.missing_sends() != 0)
      tb_report::fail($sformatf("%s: %0d sends never seen by the peer", where, peer.missing_sends()
                      ));
    peer_defaults(peer);
    peer.model = null;
  endfunction

  // rx_late_retry_contexts

  // Six allreduces of engine 0 at rank 1 of two wait for their partner's chunk. Retries for
  // our sends of all six arrive back to back, three of the collectives then finish, and the
  // same six retries arrive back to back again, and once more after all six finished. A
  // retry for a live context whose partner chunk is still missing must get one resend, and
  // one for a finished collective must be dropped as stale with nothing sent.
  task late_retry_contexts();
    tb_comm_cfg cc;
    tb_coll colls[$];
    tb_expect first_half[$];
    tb_expect second_half[$];
    int unsigned rcvd_before, stale_before, rcvd_after, stale_after;
    int expect_resends[6] = '{1, 1, 1, 2, 2, 2};
    int first_log;
    start();
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    env.sw[0].reg_write(REG_RETRY_HOLDOFF, 16);
    make_peers(6);
    for (int variant = 0; variant < 2; variant++) begin
      cc = review.peer_comm(60 + variant, variant == 0 ? 2 : 3, 1);
      cc.quota = 64;
      env.create_comm(cc);
      colls.delete();
      first_half.delete();
      second_half.delete();
      review.count(0, cc.comm, CNT_RETRY_RCVD, rcvd_before);
      review.count(0, cc.comm, CNT_STALE_DROP, stale_before);
      for (int i = 0; i < 6; i++) begin
        tb_coll coll = peer_prepare(
            peers[i], cc, i, i % 2 == 0 ? OPC_ALLREDUCE : OPC_BARRIER, 128 * (1 + i), '1
        );
        peers[i].early_step.delete();
        peer_post(cc, coll, i);
        colls.push_back(coll);
        if (i < 3) first_half.push_back(coll.expects[cc.peer_rank]);
        else second_half.push_back(coll.expects[cc.peer_rank]);
      end
      foreach (colls[i]) wait_all_sent(peers[i], $sformatf("collective %0d", i));
      first_log = env.transport.tx_log.size();

      retry_burst(colls);
      review.idle(400);
      for (int i = 0; i < 3; i++) send_all(peers[i]);
      env.wait_expects(first_half, 20000);
      review.idle(50);
      retry_burst(colls);
      review.idle(400);
      for (int i = 3; i < 6; i++) send_all(peers[i]);
      env.wait_expects(second_half, 20000);
      review.idle(50);
      retry_burst(colls);
      review.expect_quiet(500, "the retries for finished collectives");

      review.count(0, cc.comm, CNT_RETRY_RCVD, rcvd_after);
      review.count(0, cc.comm, CNT_STALE_DROP, stale_after);
      foreach (colls[i]) begin
        int resends = 0;
        for (int k = first_log; k < env.transport.tx_log.size(); k++) begin
          tb_packet pkt = env.transport.tx_log[k];
          if (data_of(pkt, 0, colls[i]) && pkt.hdr.flags[HDR_FLAG_RESEND]) resends++;
        end
        if (resends != expect_resends[i] * sends_of(peers[i]))
          tb_report::fail($sformatf(
                          "p=%0d collective %0d: %0d resends, expected %0d",
                          cc.nranks,
                          i,
                          resends,
                          expect_resends[i] * sends_of(
                              peers[i]
                          )
                          ));
        review.check_release(colls[i], cc.peer_rank);
        finish_peer(peers[i], $sformatf("p=%0d collective %0d", cc.nranks, i));
      end
      $display("RXP contexts p=%0d: RETRY_RCVD +%0d, STALE_DROP +%0d", cc.nranks,
               rcvd_after - rcvd_before, stale_after - stale_before);
      if (rcvd_after - rcvd_before != 9 * sends_of(
              peers[0]
          ) || stale_after - stale_before != 9 * sends_of(
              peers[0]
          ))
        tb_report::fail($sformatf(
                        "p=%0d: RETRY_RCVD rose by %0d and STALE_DROP by %0d, expected %0d each",
                        cc.nranks,
                        rcvd_after - rcvd_before,
                        stale_after - stale_before,
                        9 * sends_of(
                            peers[0]
                        )
                        ));
    end
    expect_free(0, "after the retries");
    env.check_idle(0);
  endtask

  function int sends_of(tb_peer peer);
    int total = 0;
    for (int i = 0; i < peer.count; i++) if (peer.outgoing[i] != 0) total++;
    return total;
  endfunction

  task wait_all_sent(tb_peer peer, string where);
    longint unsigned start_cycle = tb_cycle;
    while (peer.missing_sends() != 0) begin
      if (tb_cycle - start_cycle > 20000) begin
        tb_report::fail($sformatf("%s: our sends not out", where));
        return;
      end
      @(posedge env.ctl.clk);
    end
  endtask

  // one retry for every send of ours, every collective's on its own connection, back to back
  task retry_burst(tb_coll colls[$]);
    foreach (colls[c]) begin
      tb_peer peer = peers[c];
      for (int i = 0; i < peer.count; i++) begin
        if (peer.outgoing[i] == 0) continue;
        transport_send(retry_for(peer.hdr[i], PEER_BASE + peer.slot[i], peer.partner[i]), 10);
      end
    end
  endtask

  task send_all(tb_peer peer);
    for (int i = 0; i < peer.count; i++)
      if (peer.outgoing[i] == 0) transport_send(peer.make_packet(i, 1'b0), 1);
  endtask

  // rx_holdoff_race

  // Engine 0 at rank 0 of two. Collective A waits for its partner, so its send stays held.
  // Each later collective B has its doorbell at D, and a first run finds the cycle D + t in
  // which our send of B's pair goes out. A retry for A's send is then timed so that its
  // resend falls due d cycles from D + t, while B's partner chunk lands at D + t + d as well,
  // for d from -16 to 6: a resend, a post and an arrival of the same pair in neighbouring
  // cycles. A must get exactly one resend per retry, and every B must finish with its
  // partner chunk stored or taken once.
  task holdoff_race();
    localparam int HOLDOFF = 32;
    tb_comm_cfg cc;
    tb_coll held;
    tb_packet held_send;
    int calibration[2] = '{-1, -1};
    int runs = 0;
    int retries = 0;
    int unsigned prior[12], later[12];
    start();
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    env.sw[0].reg_write(REG_RETRY_HOLDOFF, HOLDOFF);
    make_peers(2);
    cc = review.peer_comm(80, 2, 0);
    cc.quota = 64;
    env.create_comm(cc);
    seq_next[cc.comm] = 0;
    held = peer_prepare(peers[0], cc, 0, OPC_ALLREDUCE, 512, '1);
    seq_next[cc.comm]++;
    peer_post(cc, held, 0);
    wait_all_sent(peers[0], "the held collective");
    held_send = first_send(held, 0);
    if (held_send == null) return;
    counters(0, cc.comm, prior);

    for (int offset = -16; offset <= 6; offset++) begin
      tb_coll coll;
      tb_packet chunk;
      tb_packet ours;
      longint unsigned doorbell;
      int seq = seq_next[cc.comm];
      int kind = offset % 2 == 0 ? 0 : 1;
      bit calibrating = calibration[kind] < 0;
      string where = $sformatf("holdoff race offset %0d", offset);
      seq_next[cc.comm]++;
      runs++;
      coll = peer_prepare(peers[1], cc, seq, kind == 0 ? OPC_ALLREDUCE : OPC_BARRIER, 256, '1);
      peers[1].early_step.delete();
      peer_post(cc, coll, seq);
      doorbell = tb_cycle;
      chunk = peers[1].make_packet(0, 1'b0);
      for (int i = 0; i < peers[1].count; i++)
      if (peers[1].outgoing[i] == 0) chunk = peers[1].make_packet(i, 1'b0);
      if (calibrating) begin
        wait_all_sent(peers[1], where);
        transport_send(chunk, 1);
      end else begin
        transport_send(retry_for(held_send.hdr, PEER_BASE + 1, 1),
                       calibration[kind] - HOLDOFF + offset);
        transport_send(chunk, calibration[kind] + offset);
        retries++;
      end
      env.wait_expects('{coll.expects[cc.peer_rank]}, 20000);
      review.idle(HOLDOFF + 50);
      ours = first_send(coll, 0);
      if (calibrating) begin
        if (ours != null) calibration[kind] = int'(ours.sent_cycle - doorbell);
        $display("RXP holdoff race: our send %0d cycles after the doorbell", calibration[kind]);
        offset--;
      end else if (ours != null) begin
        $display("RXP %s: partner chunk in %0d cycles from our send of the pair", where,
                 longint'(chunk.header_cycle) - longint'(ours.sent_cycle));
      end
      review.check_release(coll, cc.peer_rank);
      finish_peer(peers[1], where);
    end

    counters(0, cc.comm, later);
    if (resends_of(
            held, 0, int'(held_send.hdr.step), int'(held_send.hdr.chunk)
        ) != retries || later[CNT_RETRY_RCVD] - prior[CNT_RETRY_RCVD] != retries)
      tb_report::fail($sformatf(
                      "held collective: %0d resends and RETRY_RCVD rose by %0d for %0d retries",
                      resends_of(
                          held, 0, int'(held_send.hdr.step), int'(held_send.hdr.chunk)
                      ),
                      later[CNT_RETRY_RCVD] - prior[CNT_RETRY_RCVD],
                      retries
                      ));
    if (later[CNT_DUPLICATE] != prior[CNT_DUPLICATE] ||
        later[CNT_RETRY_SENT] != prior[CNT_RETRY_SENT] ||
        later[CNT_COMPLETION] - prior[CNT_COMPLETION] != runs)
      tb_report::fail($sformatf(
                      "DUPLICATE rose by %0d, RETRY_SENT by %0d and COMPLETION by %0d, expected 0, 0 and %0d",
                      later[CNT_DUPLICATE] - prior[CNT_DUPLICATE],
                      later[CNT_RETRY_SENT] - prior[CNT_RETRY_SENT],
                      later[CNT_COMPLETION] - prior[CNT_COMPLETION],
                      runs
                      ));
    $display("RXP holdoff race: %0d of %0d partner chunks stored",
             later[CNT_POOL_ADMIT] - prior[CNT_POOL_ADMIT], runs);
    send_all(peers[0]);
    env.wait_expects('{held.expects[cc.peer_rank]}, 20000);
    review.check_release(held, cc.peer_rank);
    finish_peer(peers[0], "the held collective");
    expect_free(0, "after the race");
    env.check_idle(0);
  endtask

  // rx_barrier_skew

  // Barriers of p = first to last engines. Every rank posts after its own delay. A header
  // from rank a reaches rank b about s(a) - s(b) + L cycles after b's own header of the step,
  // with s the delays and L the transport latency, so staircases of L and 3L, a reversed one,
  // equal delays and delays drawn from the seed bring the headers of every step in before,
  // at and after the receiver's own send of the pair.
  task barrier_skew(int first, int last);
    int strides[6];
    int rounds = 6;
    int tally[3] = '{0, 0, 0};
    if (!review.need_engines(last)) return;
    start();
    strides = '{
        int'(cfg.transport_latency),
        3 * int'(cfg.transport_latency),
        -int'(cfg.transport_latency),
        0,
        0,
        int'(cfg.transport_latency) + 4
    };
    for (int p = first; p <= last; p++) begin
      tb_comm_cfg cc = env.make_comm(40 + p, p);
      int unsigned prior[MAX_ENGINES][12];
      int per_p[3] = '{0, 0, 0};
      cc.quota = 4;
      env.create_comm(cc);
      for (int e = 0; e < p; e++) counters(e, cc.comm, prior[e]);
      for (int round = 0; round < rounds; round++) begin
        tb_coll coll = env.prepare_coll(cc, OPC_BARRIER, DT_FP32, OP_SUM, 0);
        int delays[$];
        int stride = strides[round];
        for (int rank = 0; rank < p; rank++) begin
          if (round == 3) delays.push_back($urandom_range(0, 3 * cfg.transport_latency));
          else if (stride < 0) delays.push_back((p - 1 - rank) * -stride);
          else delays.push_back(rank * stride);
        end
        for (int rank = 0; rank < p; rank++) begin
          automatic int member = rank;
          automatic int delay = delays[rank];
          fork
            begin
              repeat (delay) @(posedge env.ctl.clk);
              env.post_member(cc, coll, member);
            end
          join_none
        end
        while (coll.posted < p) @(posedge env.ctl.clk);
        env.wait_expects(coll.expects, 20000);
        review.idle(50);
        classify_engines(coll, per_p);
      end
      for (int e = 0; e < p; e++) begin
        int unsigned later[12];
        counters(e, cc.comm, later);
        if (later[CNT_COMPLETION] - prior[e][CNT_COMPLETION] != rounds ||
            later[CNT_DUPLICATE] != prior[e][CNT_DUPLICATE] ||
            later[CNT_RETRY_SENT] != prior[e][CNT_RETRY_SENT])
          tb_report::fail($sformatf(
                          "p=%0d engine %0d: COMPLETION rose by %0d, DUPLICATE by %0d and RETRY_SENT by %0d",
                          p,
                          e,
                          later[CNT_COMPLETION] - prior[e][CNT_COMPLETION],
                          later[CNT_DUPLICATE] - prior[e][CNT_DUPLICATE],
                          later[CNT_RETRY_SENT] - prior[e][CNT_RETRY_SENT]
                          ));
      end
      $display("RXP barriers p=%0d: headers %0d before, %0d at and %0d after our send of the pair",
               p, per_p[BEFORE], per_p[AT], per_p[AFTER]);
      for (int k = 0; k < 3; k++) tally[k] += per_p[k];
    end
    check_tally(tally, "barriers");
  endtask

  function void check_tally(int tally[3], string what);
    $display("RXP %s: headers %0d before, %0d at and %0d after our send of the pair", what,
             tally[BEFORE], tally[AT], tally[AFTER]);
    if (tally[BEFORE] == 0 || tally[AT] == 0 || tally[AFTER] == 0)
      tb_report::fail($sformatf(
                      "%s: no header arrived %s our send of its pair",
                      what,
                      tally[BEFORE] == 0 ? "before" : tally[AT] == 0 ? "at" : "after"
                      ));
  endfunction

  function int arrival_class(longint unsigned header, longint unsigned own);
    longint delta = longint'(header) - longint'(own);
    if (delta < -AT_WINDOW) return BEFORE;
    if (delta > AT_WINDOW) return AFTER;
    return AT;
  endfunction

  // Every data packet an engine took is set against its own send of the same pair. A receive
  // that forms a pair alone has no such send and is left out.
  function void classify_engines(tb_coll coll, ref int per_p[3]);
    for (int rank = 0; rank < coll.nranks; rank++) begin
      int e = coll.engines[rank];
      int count = erm_dpi_coll_plan(coll.model, rank);
      longint unsigned own[longint unsigned];
      int pair_of[longint unsigned];
      int send_chunk[longint unsigned];
      for (int i = 0; i < count; i++) begin
        bit [143:0] bits;
        erm_hdr_t hdr;
        int outgoing, peer, slot, pair;
        erm_dpi_plan_pkt(coll.model, i, bits, outgoing, peer, slot, pair);
        hdr = bits;
        if (outgoing == 0) pair_of[tb_peer::step_key(int'(hdr.step), int'(hdr.chunk))] = pair;
        else send_chunk[tb_peer::step_key(int'(hdr.step), pair)] = int'(hdr.chunk);
      end
      foreach (env.transport.tx_log[i]) begin
        tb_packet pkt = env.transport.tx_log[i];
        if (data_of(pkt, e, coll) && !pkt.hdr.flags[HDR_FLAG_RESEND])
          own[tb_peer::step_key(int'(pkt.hdr.step), int'(pkt.hdr.chunk))] = pkt.sent_cycle;
      end
      foreach (env.transport.tx_log[i]) begin
        tb_packet pkt = env.transport.tx_log[i];
        longint unsigned key;
        int step;
        if (pkt.dst != e || pkt.hdr.pkt_type != PKT_DATA || !tb_tests_review::same_coll(
                pkt.hdr, coll
            ))
          continue;
        step = int'(pkt.hdr.step);
        key  = tb_peer::step_key(step, int'(pkt.hdr.chunk));
        if (!pair_of.exists(key)) continue;
        if (step == STEP_POSTFOLD) step = STEP_FOLD;
        key = tb_peer::step_key(step, pair_of[key]);
        if (!send_chunk.exists(key)) continue;
        key = tb_peer::step_key(step, send_chunk[key]);
        if (own.exists(key)) per_p[arrival_class(pkt.header_cycle, own[key])]++;
      end
    end
  endfunction

  // rx_barrier_skew_peer, rx_barrier_skew_peer_wide

  // Barriers of p = first to last with engine 0 against the peer model, at rank 0 and p - 1
  // for even p and at rank 1 and p / 2 for odd p, six runs each. The peer sends each step once
  // our send of the pair is out, then every step before our doorbell, then every step at
  // once three cycles ahead of the cycle in which the first run sent our first header. In the
  // last three runs the peer's packets go one by one: one and five cycles after our send of
  // the pair, and then timed from the turnarounds of the fourth run to land three cycles
  // ahead of it, so every step's header comes in before, at and after our send of its pair.
  task barrier_skew_peer(int first, int last);
    int tally[3] = '{0, 0, 0};
    start();
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    make_peers(1);
    for (int p = first; p <= last; p++) begin
      int ranks[2];
      ranks = p % 2 == 0 ? '{0, p - 1} : '{1, p / 2};
      foreach (ranks[r]) begin
        tb_comm_cfg cc = review.peer_comm(100 + 2 * p + r, p, ranks[r]);
        int calibration = 0;
        int turn[int];
        int per_case[3] = '{0, 0, 0};
        int unsigned prior[12], later[12];
        env.create_comm(cc);
        seq_next[cc.comm] = 0;
        counters(0, cc.comm, prior);
        for (int run = 0; run < 6; run++) begin
          tb_coll coll;
          tb_peer peer = peers[0];
          int seq = seq_next[cc.comm];
          longint unsigned doorbell;
          string where = $sformatf("p=%0d rank %0d run %0d", p, ranks[r], run);
          seq_next[cc.comm]++;
          coll = peer_prepare(peer, cc, seq, OPC_BARRIER, 0, run == 1 ? 0 : '1);
          if (run == 0) peer.early_step.delete();
          if (run == 1) wait_released(peer, where);
          peer_post(cc, coll, seq);
          doorbell = tb_cycle;
          case (run)
            0: peer.hold_until = 0;
            2:
            peer.hold_until = longint'(doorbell) +
                longint'(calibration - 3 - int'(cfg.transport_latency));
            3: release_paced(peer, coll, 0, 1, turn, where);
            4: release_paced(peer, coll, 0, 5, turn, where);
            5:
            release_paced(peer, coll, longint'(doorbell) + longint'(calibration), -3, turn, where);
            default: ;
          endcase
          env.wait_expects('{coll.expects[cc.peer_rank]}, 20000);
          review.idle(20);
          if (run == 0) begin
            tb_packet ours = first_send(coll, 0);
            if (ours != null) calibration = int'(ours.sent_cycle - doorbell);
          end
          if (!coll.expects[cc.peer_rank].done || run >= 2) show_run(peer, coll, doorbell, where);
          classify_peer(peer, coll, per_case);
          finish_peer(peer, where);
        end
        counters(0, cc.comm, later);
        if (later[CNT_COMPLETION] - prior[CNT_COMPLETION] != 6 ||
            later[CNT_DUPLICATE] != prior[CNT_DUPLICATE] ||
            later[CNT_RETRY_SENT] != prior[CNT_RETRY_SENT])
          tb_report::fail($sformatf(
                          "p=%0d rank %0d: COMPLETION rose by %0d, DUPLICATE by %0d and RETRY_SENT by %0d",
                          p,
                          ranks[r],
                          later[CNT_COMPLETION] - prior[CNT_COMPLETION],
                          later[CNT_DUPLICATE] - prior[CNT_DUPLICATE],
                          later[CNT_RETRY_SENT] - prior[CNT_RETRY_SENT]
                          ));
        $display("RXP barriers p=%0d rank %0d: headers %0d before, %0d at and %0d after our send",
                 p, ranks[r], per_case[BEFORE], per_case[AT], per_case[AFTER]);
        for (int k = 0; k < 3; k++) tally[k] += per_case[k];
      end
    end
    check_tally(tally, "peer barriers");
    env.check_idle(0);
  endtask

  // our send of the pair of the peer's receive index, -1 when the receive forms a pair alone
  function int own_send(tb_peer peer, int index);
    longint unsigned same_pair = tb_peer::step_key(int'(peer.hdr[index].step), peer.pair[index]);
    if (peer.out_index.exists(same_pair)) return peer.out_index[same_pair];
    if (peer.hdr[index].step == STEP_POSTFOLD && peer.out_index.exists(
            tb_peer::step_key(0, peer.pair[index])
        ))
      return peer.out_index[tb_peer::step_key(0, peer.pair[index])];
    return -1;
  endfunction

  function longint unsigned sent_cycle(tb_coll coll, erm_hdr_t hdr);
    foreach (env.transport.tx_log[k]) begin
      tb_packet pkt = env.transport.tx_log[k];
      if (data_of(
              pkt, 0, coll
          ) && pkt.hdr.step == hdr.step && pkt.hdr.chunk == hdr.chunk &&
              !pkt.hdr.flags[HDR_FLAG_RESEND])
        return pkt.sent_cycle;
    end
    return 0;
  endfunction

  // The peer's packets go by hand, in the schedule's order, each once the one before it is
  // in. With first at 0, each goes gap cycles after our send of its pair is out, or at once
  // when its pair has no send of ours, and turn keeps the cycles from the header of the
  // receive before to our send. Otherwise the first lands gap cycles from cycle first and
  // every later one gap cycles from where turn puts our send.
  task release_paced(tb_peer peer, tb_coll coll, longint unsigned first, int gap, ref int turn[int],
                     input string where);
    longint unsigned previous = 0;
    for (int i = 0; i < peer.count; i++) begin
      int own;
      tb_packet pkt;
      longint target = 0;
      longint unsigned start_cycle = tb_cycle;
      if (peer.outgoing[i] != 0) continue;
      own = own_send(peer, i);
      pkt = peer.make_packet(i, 1'b0);
      if (first != 0 && previous == 0) target = longint'(first) + gap;
      else if (first != 0 && own >= 0 && turn.exists(i))
        target = longint'(previous) + turn[i] + gap;
      if (first == 0 && own >= 0) begin
        while (peer.seen[own] == 0 && tb_cycle - start_cycle < 20000) @(posedge env.ctl.clk);
        if (previous != 0)
          turn[i] = int'(longint'(sent_cycle(coll, peer.hdr[own])) - longint'(previous));
      end
      peer.released[i] = 1'b1;
      peer.released_pkt[i] = pkt;
      if (first == 0) transport_send(pkt, gap);
      else
        transport_send(pkt,
                       target > longint'(tb_cycle) + 1 ? int'(target - longint'(tb_cycle)) - 1 : 1);
      while (pkt.header_cycle == 0 && tb_cycle - start_cycle < 20000) @(posedge env.ctl.clk);
      if (pkt.header_cycle == 0) begin
        tb_report::fail($sformatf("%s: the peer's step %0d not taken", where, peer.hdr[i].step));
        return;
      end
      previous = pkt.header_cycle;
    end
  endtask

  // a run's packets in cycles from the doorbell
  function void show_run(tb_peer peer, tb_coll coll, longint unsigned doorbell, string where);
    string text = "";
    for (int i = 0; i < peer.count; i++) begin
      if (peer.outgoing[i] != 0 || !peer.released[i]) continue;
      text = {
        text,
        $sformatf(
            " in step %0d at %0d",
            peer.hdr[i].step,
            longint'(peer.released_pkt[i].header_cycle) - longint'(doorbell)
        )
      };
    end
    foreach (env.transport.tx_log[k]) begin
      tb_packet pkt = env.transport.tx_log[k];
      if (pkt.src == 0 && tb_tests_review::same_coll(pkt.hdr, coll))
        text = {
          text,
          $sformatf(
              " out type %0d step %0d at %0d",
              pkt.hdr.pkt_type,
              pkt.hdr.step,
              longint'(pkt.sent_cycle) - longint'(doorbell)
          )
        };
    end
    $display("RXP %s:%s", where, text);
  endfunction

  // The peer's packets against our own send of the same pair.
  function void classify_peer(tb_peer peer, tb_coll coll, ref int per_case[3]);
    for (int i = 0; i < peer.count; i++) begin
      longint unsigned same_pair;
      int own = -1;
      tb_packet ours;
      if (peer.outgoing[i] != 0 || !peer.released[i]) continue;
      same_pair = tb_peer::step_key(int'(peer.hdr[i].step), peer.pair[i]);
      if (peer.out_index.exists(same_pair)) own = peer.out_index[same_pair];
      else if (peer.hdr[i].step == STEP_POSTFOLD && peer.out_index.exists(
              tb_peer::step_key(0, peer.pair[i])
          ))
        own = peer.out_index[tb_peer::step_key(0, peer.pair[i])];
      if (own < 0) continue;
      ours = null;
      foreach (env.transport.tx_log[k]) begin
        tb_packet pkt = env.transport.tx_log[k];
        if (data_of(
                pkt, 0, coll
            ) && pkt.hdr.step == peer.hdr[own].step && pkt.hdr.chunk == peer.hdr[own].chunk)
          ours = pkt;
      end
      if (ours != null && peer.released_pkt[i].header_cycle != 0)
        per_case[arrival_class(peer.released_pkt[i].header_cycle, ours.sent_cycle)]++;
    end
  endfunction
endclass
