// Directed tests of the receive counters as a collective ends
class tb_tests_rx_count;
  tb_env env;
  tb_cfg cfg;
  tb_tests_review review;
  tb_tests_rx_pressure rx;

  localparam int SWEEP_COMM = 201;
  localparam int WATCHDOG_COMM = 202;
  localparam int WATCHDOG_LIMIT = 250;
  localparam int WATCHDOG_PHASE = 256;
  localparam int HOLDOFF = 64;
  localparam int SWEEP_LENGTH = 512;
  localparam int WATCHDOG_LENGTH = 1024;

  // cycles from our send reaching the peer to the partner's chunk
  localparam int LEAD = 40;

  // An RX header is taken one cycle after its packet is due in the transport.
  localparam int RX_LAG = 1;

  // A packet taken this many cycles or more before its collective's completion entry is
  // written must find the context live. Nearer the write either row may apply, because the
  // context is looked up a few cycles after the header and the entry is posted before its write.
  localparam int LIVE_MARGIN = 32;

  // The last write response of the destination also reaches the context a few cycles after
  // its handshake, so an abort taken this close after it may still find the context waiting.
  localparam int RESPONSE_MARGIN = 4;

  // what lands beside the partner's chunk
  localparam int RETRY = 0;
  localparam int ABORT = 1;
  localparam int TWIN = 2;

  // outcomes of a sweep, the third for an abort that a context ignores once its writes are in
  localparam int LIVE = 0;
  localparam int GONE = 1;
  localparam int ANSWERED = 2;
  localparam int OUTCOMES = 3;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    review   = new(env);
    rx       = new(env);
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "rx_count_watchdog_retry",
        "rx_count_retry",
        "rx_count_abort",
        "rx_count_twin"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_rx_count tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "rx_count_watchdog_retry": watchdog_retry();
      "rx_count_retry": sweep(RETRY);
      "rx_count_abort": sweep(ABORT);
      "rx_count_twin": sweep(TWIN);
      default: tb_report::fail({"unknown test ", name});
    endcase
    rx.check_rx_port();
  endtask

  // common steps

  task start();
    rx.start();
    env.sb.check_packets  = 1'b0;
    env.mem[0].log_reads  = 1'b1;
    env.mem[0].log_writes = 1'b1;
  endtask

  function int next_seq(tb_comm_cfg cc);
    if (!rx.seq_next.exists(cc.comm)) rx.seq_next[cc.comm] = 0;
    return rx.seq_next[cc.comm]++;
  endfunction

  // index of our send, or of the partner's chunk, in the peer's schedule
  function int plan_index(tb_peer peer, bit ours);
    for (int i = 0; i < peer.count; i++) if ((peer.outgoing[i] != 0) == ours) return i;
    return -1;
  endfunction

  function longint unsigned written_cycle(tb_expect ex);
    return env.mem[0].cpl_write_cycle.exists(ex.tag) ? env.mem[0].cpl_write_cycle[ex.tag] : 0;
  endfunction

  // The cycle of the write response that completed our destination, taking each byte's first
  // OKAY response among the bursts logged since entry first, or 0 while a byte has none.
  function longint unsigned destination_answered(tb_coll coll, int first);
    longint unsigned dst = coll.dst[0];
    longint unsigned answered[longint unsigned];
    longint unsigned last = 0;
    for (int i = first; i < env.mem[0].write_log.size(); i++) begin
      tb_axi_burst burst = env.mem[0].write_log[i];
      if (burst.resp != tb_host_mem::AXI_RESP_OKAY || burst.resp_cycle == 0) continue;
      if (!env.mem[0].burst_touches(burst, dst, coll.length)) continue;
      foreach (burst.lines[beat]) begin
        longint unsigned line_addr = burst.lines[beat] * LINE_BYTES;
        for (int b = 0; b < KEEP_W; b++) begin
          longint unsigned addr = line_addr + b;
          if (!burst.strobes[beat][b] || addr < dst || addr >= dst + coll.length) continue;
          if (!answered.exists(addr) || burst.resp_cycle < answered[addr])
            answered[addr] = burst.resp_cycle;
        end
      end
    end
    if (answered.size() != coll.length) return 0;
    foreach (answered[addr]) if (answered[addr] > last) last = answered[addr];
    return last;
  endfunction

  // abort packets of a collective that engine 0 sent since log entry first
  function void aborts_out(tb_coll coll, int first, ref tb_packet found[$]);
    found.delete();
    for (int i = first; i < env.transport.tx_log.size(); i++) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src == 0 && pkt.hdr.pkt_type == PKT_ABORT && tb_tests_review::same_coll(
              pkt.hdr, coll
          ))
        found.push_back(pkt);
    end
  endfunction

  // exactly one abort packet on the given handle, with the reason and rank the spec names
  function void check_abort_out(tb_packet found[$], int dst, status_e reason, string where);
    if (found.size() != 1) begin
      tb_report::fail($sformatf("%s: %0d abort packets sent, expected 1", where, found.size()));
      return;
    end
    if (found[0].dst != dst || found[0].hdr.reason != 8'(reason) || found[0].hdr.src_rank != 0)
      tb_report::fail($sformatf(
                      "%s: abort packet to %0d reason %0d src_rank %0d, expected to %0d reason %0d src_rank 0",
                      where,
                      found[0].dst,
                      found[0].hdr.reason,
                      found[0].hdr.src_rank,
                      dst,
                      reason
                      ));
  endfunction

  function string rises_text(int unsigned prior[12], int unsigned later[12]);
    string text = "";
    for (int i = 0; i < 12; i++) text = {text, $sformatf(" %0d", later[i] - prior[i])};
    return text;
  endfunction

  function string counter_name(int index);
    cnt_idx_e counter = cnt_idx_e'(index);
    string name = counter.name();
    return name.substr(4, name.len() - 1);
  endfunction

  // every counter rose by exactly what the outcome names
  function void check_rises(int unsigned prior[12], int unsigned later[12], int expected[12],
                            string where);
    for (int i = 0; i < 12; i++) begin
      string name = counter_name(i);
      if (later[i] - prior[i] != expected[i]) begin
        tb_report::fail($sformatf(
                        "%s: %s rose by %0d, expected %0d (counters 0 to 11 rose by%s)",
                        where,
                        name,
                        later[i] - prior[i],
                        expected[i],
                        rises_text(
                            prior, later
                        )
                        ));
        return;
      end
    end
  endfunction

  // Where a header was taken against the completion write: after it the collective has
  // finished, and far enough ahead of it the context is live.
  function int side_of(longint unsigned header, longint unsigned written, output bit known);
    known = 1'b1;
    if (written != 0 && header > written) return GONE;
    if (written != 0 && longint'(header) + LIVE_MARGIN <= longint'(written)) return LIVE;
    known = 1'b0;
    return LIVE;
  endfunction

  function void check_sweep(int tally[OUTCOMES], string what);
    $display(
        "RXC %s: %0d found the context live, %0d found it live with its writes answered, %0d found it finished",
        what, tally[LIVE], tally[ANSWERED], tally[GONE]);
    if (tally[LIVE] == 0 || tally[GONE] == 0)
      tb_report::fail($sformatf("%s: the sweep did not cross the end of the collective", what));
  endfunction

  // rx_count_watchdog_retry

  // Engine 0 at rank 0 of two against a silent partner, so every allreduce ends by the
  // watchdog. A first run finds when our abort packet leaves, and every later run lands one
  // retry for our send at an offset from that cycle, on the partner's handle.
  task watchdog_retry();
    tb_comm_cfg cc;
    int calibration = -1;
    int tally[OUTCOMES] = '{default: 0};
    start();
    env.sw[0].reg_write(REG_WATCHDOG_LIMIT, WATCHDOG_LIMIT);
    env.sw[0].reg_write(REG_RETRY_HOLDOFF, HOLDOFF);
    cc = review.peer_comm(WATCHDOG_COMM, 2, 0);
    env.create_comm(cc);
    watchdog_once(cc, 0, calibration, tally);
    for (int offset = -12; offset <= 44; offset++) watchdog_once(cc, offset, calibration, tally);
    check_sweep(tally, "watchdog retries");
    rx.expect_free(0, "after the watchdog retries");
    env.check_idle(0);
  endtask

  // With a holdoff of 64 cycles, the resend of a retry taken 12 cycles before our abort
  // packet would fall due after the abort, so no retry of the sweep may get one.
  task watchdog_once(tb_comm_cfg cc, int offset, inout int calibration, ref int tally[OUTCOMES]);
    tb_peer peer = env.peer;
    bit calibrating = calibration < 0;
    int seq = next_seq(cc);
    int send;
    int resends;
    int expected[12];
    int unsigned prior[12], later[12];
    int unsigned rcvd, stale;
    tb_coll coll;
    tb_expect ex;
    tb_packet retry = null;
    tb_packet found[$];
    longint unsigned doorbell;
    longint unsigned written;
    longint unsigned abort_cycle;
    bit known;
    int side;
    int log_start = env.transport.tx_log.size();
    string where = calibrating ? "watchdog calibration" : $sformatf(
        "watchdog retry offset %0d", offset
    );

    rx.counters(0, cc.comm, prior);
    coll = rx.peer_prepare(peer, cc, seq, OPC_ALLREDUCE, WATCHDOG_LENGTH, '1);
    send = plan_index(peer, 1'b1);

    // The spec places the expiry only within 256 cycles, so every doorbell rings at one
    // phase of 256 cycles to keep our abort packet where the calibration found it.
    while (tb_cycle % WATCHDOG_PHASE != 0) @(posedge env.ctl.clk);
    rx.peer_post(cc, coll, seq);
    doorbell = tb_cycle;
    ex = coll.expects[cc.peer_rank];
    ex.allowed = '{ST_ABORT_WATCHDOG};
    if (!calibrating) begin
      retry = rx.retry_for(peer.hdr[send], PEER_BASE + peer.slot[send], peer.partner[send]);
      rx.transport_send(retry, calibration + offset - RX_LAG);
    end
    env.wait_expects('{ex}, 20000);
    if (retry != null) review.wait_delivered(retry, 20000);
    review.idle(150);

    written = written_cycle(ex);
    aborts_out(coll, log_start, found);
    check_abort_out(found, PEER_BASE + peer.slot[send], ST_ABORT_WATCHDOG, where);
    abort_cycle = found.size() > 0 ? found[0].sent_cycle : 0;
    if (calibrating) begin
      calibration = int'(abort_cycle - doorbell);
      $display("RXC watchdog: abort packet %0d cycles after the doorbell, entry %0d after it",
               calibration, longint'(written) - longint'(abort_cycle));
      rx.finish_peer(peer, where);
      return;
    end

    rx.counters(0, cc.comm, later);
    rcvd = later[CNT_RETRY_RCVD] - prior[CNT_RETRY_RCVD];
    stale = later[CNT_STALE_DROP] - prior[CNT_STALE_DROP];
    resends = rx.resends_of(coll, 0, int'(peer.hdr[send].step), int'(peer.hdr[send].chunk));
    $display(
        "RXC %s: retry %0d cycles from our abort packet and %0d from the entry write: RETRY_RCVD +%0d, STALE_DROP +%0d, %0d resends",
        where, longint'(retry.header_cycle) - longint'(abort_cycle),
        longint'(retry.header_cycle) - longint'(written), rcvd, stale, resends);
    if (rcvd + stale != 1) begin
      tb_report::fail(
          $sformatf(
          "%s: RETRY_RCVD rose by %0d and STALE_DROP by %0d for one retry", where, rcvd, stale));
    end else begin
      side = side_of(retry.header_cycle, written, known);
      if (known && side == GONE && rcvd != 0)
        tb_report::fail($sformatf(
                        "%s: a retry taken %0d cycles after the completion write counted RETRY_RCVD",
                        where,
                        retry.header_cycle - written
                        ));
      if (known && side == LIVE && stale != 0)
        tb_report::fail($sformatf(
                        "%s: a retry taken %0d cycles before the completion write counted STALE_DROP",
                        where,
                        written - retry.header_cycle
                        ));
      if (rcvd != 0) tally[LIVE]++;
      else tally[GONE]++;
    end
    if (resends != 0)
      tb_report::fail($sformatf("%s: %0d resends for an aborting context", where, resends));
    expected = '{default: 0};
    expected[CNT_RETRY_RCVD] = int'(rcvd);
    expected[CNT_STALE_DROP] = int'(stale);
    expected[CNT_ABORT] = 1;
    check_rises(prior, later, expected, where);
    rx.finish_peer(peer, where);
  endtask

  // rx_count_retry, rx_count_abort, rx_count_twin

  // Engine 0 at rank 0 of two, one 512-byte allreduce at a time. The partner's chunk lands
  // once our send of the pair is out, and a retry for our send, an abort, or a second copy of
  // the chunk lands on the same connection at an offset from it. A first run without the
  // extra packet finds when the completion entry is written, and the offsets then run one
  // cycle apart over the 40 cycles ahead of that write and 20 after it.
  task sweep(int kind);
    tb_comm_cfg cc;
    int calibration = -1;
    int offsets[$];
    int tally[OUTCOMES] = '{default: 0};
    string what = kind == RETRY ? "retries" : kind == ABORT ? "aborts" : "second copies";
    start();
    env.sw[0].reg_write(REG_RETRY_HOLDOFF, 4);
    cc = review.peer_comm(SWEEP_COMM, 2, 0);
    env.create_comm(cc);
    sweep_once(cc, kind, 0, calibration, tally);

    // Only a retry goes ahead of the chunk. An abort there would end the collective before
    // its data, and a copy ahead of the chunk would be the chunk itself.
    if (kind == RETRY) for (int offset = -8; offset < 0; offset++) offsets.push_back(offset);
    for (int offset = 5; offset < calibration - 40; offset += 5) offsets.push_back(offset);
    for (int offset = calibration - 40; offset <= calibration + 20; offset++)
      if (offset >= 5) offsets.push_back(offset);
    foreach (offsets[i]) sweep_once(cc, kind, offsets[i], calibration, tally);
    check_sweep(tally, what);
    rx.expect_free(0, {"after the ", what});
    env.check_idle(0);
  endtask

  task sweep_once(tb_comm_cfg cc, int kind, int offset, inout int calibration,
                  ref int tally[OUTCOMES]);
    tb_peer peer = env.peer;
    bit calibrating = calibration < 0;
    int seq = next_seq(cc);
    int send, receive;
    tb_coll coll;
    tb_expect ex;
    tb_packet chunk;
    tb_packet extra = null;
    longint unsigned written;
    longint unsigned answered;
    int log_start = env.transport.tx_log.size();
    int write_start = env.mem[0].write_log.size();
    int unsigned prior[12], later[12];
    string where = calibrating ? "calibration" : $sformatf(
        "%s offset %0d", kind == RETRY ? "retry" : kind == ABORT ? "abort" : "copy", offset
    );

    rx.counters(0, cc.comm, prior);
    coll = rx.peer_prepare(peer, cc, seq, OPC_ALLREDUCE, SWEEP_LENGTH, '1);
    send = plan_index(peer, 1'b1);
    receive = plan_index(peer, 1'b0);
    rx.peer_post(cc, coll, seq);
    ex = coll.expects[cc.peer_rank];
    if (kind == ABORT) ex.allowed = '{ST_OK, ST_PEER_ABORT};
    rx.wait_pair_sent(peer, receive, where);

    chunk = peer.make_packet(receive, 1'b0);
    if (!calibrating) begin
      case (kind)
        RETRY: extra = rx.retry_for(peer.hdr[send], chunk.src, peer.partner[send]);
        ABORT:
        extra = review.header_packet(
            chunk.src,
            PKT_ABORT,
            cc.comm,
            cc.gen,
            seq,
            0,
            0,
            peer.partner[send],
            int'(ST_PEER_ABORT)
        );
        default: extra = tb_tests_rx_pressure::twin_of(chunk);
      endcase
    end
    if (extra != null && offset < 0) rx.transport_send(extra, LEAD + offset);
    rx.transport_send(chunk, LEAD);
    if (extra != null && offset >= 0) rx.transport_send(extra, LEAD + offset);
    env.wait_expects('{ex}, 20000);
    review.wait_delivered(chunk, 20000);
    if (extra != null) review.wait_delivered(extra, 20000);
    review.idle(150);

    written  = written_cycle(ex);
    answered = destination_answered(coll, write_start);
    if (calibrating) begin
      calibration = int'(longint'(written) - longint'(chunk.header_cycle));
      $display(
          "RXC calibration: completion entry written %0d cycles after the partner's chunk and %0d after the last write response",
          calibration, longint'(written) - longint'(answered));
      rx.finish_peer(peer, where);
      return;
    end
    rx.counters(0, cc.comm, later);
    $display(
        "RXC %s: header %0d cycles from the partner's chunk, %s and %0d from the entry write, %0d resends, counters rose by%s",
        where, longint'(extra.header_cycle) - longint'(chunk.header_cycle),
        answered == 0 ? "no last write response" : $sformatf
        ("%0d from the last write response", longint'(extra.header_cycle) - longint'(answered)),
        longint'(extra.header_cycle) - longint'(written), rx.resends_of(
        coll, 0, int'(peer.hdr[send].step), int'(peer.hdr[send].chunk)), rises_text(prior, later));
    case (kind)
      RETRY:
      check_retry(coll, peer, send, chunk, extra, written, log_start, prior, later, where, tally);
      ABORT:
      check_abort(coll, peer, send, extra, answered, written, log_start, prior, later, where,
                  tally);
      default: check_twin(coll, chunk, extra, written, log_start, prior, later, where, tally);
    endcase
    review.check_release(coll, cc.peer_rank);
    rx.finish_peer(peer, where);
  endtask

  // One counter per retry, and one resend while the context still holds the send. A retry
  // ahead of the partner's chunk is one the partner sent before its data, so it must be resent.
  function void check_retry(tb_coll coll, tb_peer peer, int send, tb_packet chunk, tb_packet retry,
                            longint unsigned written, int log_start, int unsigned prior[12],
                            int unsigned later[12], string where, ref int tally[OUTCOMES]);
    int unsigned rcvd = later[CNT_RETRY_RCVD] - prior[CNT_RETRY_RCVD];
    int unsigned stale = later[CNT_STALE_DROP] - prior[CNT_STALE_DROP];
    int resends = rx.resends_of(coll, 0, int'(peer.hdr[send].step), int'(peer.hdr[send].chunk));
    int expected[12] = '{default: 0};
    bit known;
    int side;
    check_no_aborts(coll, log_start, where);
    if (rcvd + stale != 1) begin
      tb_report::fail($sformatf(
                      "%s: RETRY_RCVD rose by %0d and STALE_DROP by %0d for one retry, %0d resends",
                      where,
                      rcvd,
                      stale,
                      resends
                      ));
      return;
    end
    side = side_of(retry.header_cycle, written, known);
    if (known && side == GONE && rcvd != 0)
      tb_report::fail($sformatf(
                      "%s: a retry taken %0d cycles after the completion write counted RETRY_RCVD",
                      where,
                      retry.header_cycle - written
                      ));
    if (known && side == LIVE && stale != 0)
      tb_report::fail($sformatf(
                      "%s: a retry taken %0d cycles before the completion write counted STALE_DROP",
                      where,
                      written - retry.header_cycle
                      ));
    if (resends > int'(rcvd))
      tb_report::fail(
          $sformatf(
          "%s: %0d resends for a retry that counted RETRY_RCVD %0d times", where, resends, rcvd));
    if (retry.header_cycle < chunk.header_cycle && resends != 1)
      tb_report::fail($sformatf(
                      "%s: a retry ahead of the partner's chunk got %0d resends", where, resends));
    if (rcvd != 0) tally[LIVE]++;
    else tally[GONE]++;
    expected[CNT_RETRY_RCVD] = int'(rcvd);
    expected[CNT_STALE_DROP] = int'(stale);
    expected[CNT_COMPLETION] = 1;
    check_rises(prior, later, expected, where);
  endfunction

  // A context still waiting for a write response of its destination aborts with PEER_ABORT,
  // counts nothing and sends its own abort. Once its last write is answered it ignores the
  // abort and completes OK, and after its completion is posted the abort counts STALE_DROP.
  function void check_abort(tb_coll coll, tb_peer peer, int send, tb_packet abort_in,
                            longint unsigned answered, longint unsigned written, int log_start,
                            int unsigned prior[12], int unsigned later[12], string where,
                            ref int tally[OUTCOMES]);
    tb_expect ex = coll.expects[0];
    tb_packet found[$];
    int expected[12] = '{default: 0};
    longint unsigned header = abort_in.header_cycle;
    bit peer_abort = ex.done && ex.seen.status == ST_PEER_ABORT;
    bit stale = later[CNT_STALE_DROP] != prior[CNT_STALE_DROP];
    bit known;
    int side = side_of(header, written, known);
    aborts_out(coll, log_start, found);

    // aborted
    if (peer_abort) begin
      expected[CNT_ABORT] = 1;
      check_rises(prior, later, expected, where);
      check_abort_out(found, PEER_BASE + peer.slot[send], ST_PEER_ABORT, where);
      if (known && side == GONE)
        tb_report::fail($sformatf(
                        "%s: an abort taken %0d cycles after the completion write ended the collective",
                        where,
                        header - written
                        ));
      else if (answered != 0 && header >= answered + RESPONSE_MARGIN)
        tb_report::fail($sformatf(
                        "%s: an abort taken %0d cycles after the destination's last write response ended the collective",
                        where,
                        header - answered
                        ));
      tally[LIVE]++;
      return;
    end

    // completed OK, with STALE_DROP or with nothing
    expected[CNT_STALE_DROP] = stale ? 1 : 0;
    expected[CNT_COMPLETION] = 1;
    if (later[CNT_STALE_DROP] - prior[CNT_STALE_DROP] > 1)
      tb_report::fail($sformatf(
                      "%s: the collective completed OK and STALE_DROP rose by %0d for one abort",
                      where,
                      later[CNT_STALE_DROP] - prior[CNT_STALE_DROP]
                      ));
    else check_rises(prior, later, expected, where);
    if (found.size() != 0)
      tb_report::fail(
          $sformatf(
          "%s: %0d abort packets sent by a collective that completed OK", where, found.size()));
    if (answered == 0)
      tb_report::fail($sformatf(
                      "%s: the collective completed OK without a write response for every byte of its destination",
                      where
                      ));
    if (stale && known && side == LIVE)
      tb_report::fail($sformatf(
                      "%s: an abort taken %0d cycles before the completion write was dropped",
                      where,
                      written - header
                      ));
    else if (stale && answered != 0 && header + RESPONSE_MARGIN <= answered)
      tb_report::fail($sformatf(
                      "%s: an abort taken %0d cycles before the destination's last write response was dropped",
                      where,
                      answered - header
                      ));
    if (!stale && known && side == GONE)
      tb_report::fail($sformatf(
                      "%s: an abort taken %0d cycles after the completion write counted nothing",
                      where,
                      header - written
                      ));
    if (!stale && answered != 0 && header < answered)
      tb_report::fail($sformatf(
                      "%s: an abort taken %0d cycles before the destination's last write response was ignored",
                      where,
                      answered - header
                      ));
    if (stale) tally[GONE]++;
    else tally[ANSWERED]++;
  endfunction

  // A copy of a received chunk is a duplicate while the context is live, and data of a
  // finished collective, answered with one abort on the arriving handle, once it is not.
  function void check_twin(tb_coll coll, tb_packet chunk, tb_packet twin, longint unsigned written,
                           int log_start, int unsigned prior[12], int unsigned later[12],
                           string where, ref int tally[OUTCOMES]);
    int unsigned duplicate = later[CNT_DUPLICATE] - prior[CNT_DUPLICATE];
    int unsigned late = later[CNT_SEQ_DROP] - prior[CNT_SEQ_DROP];
    int expected[12] = '{default: 0};
    tb_packet found[$];
    bit known;
    int side;
    aborts_out(coll, log_start, found);
    if (duplicate + late != 1) begin
      tb_report::fail($sformatf(
                      "%s: DUPLICATE rose by %0d and SEQ_DROP by %0d for one copy, %0d aborts sent",
                      where,
                      duplicate,
                      late,
                      found.size()
                      ));
      return;
    end
    if (late != 0) check_abort_out(found, twin.src, ST_PEER_ABORT, where);
    else if (found.size() != 0)
      tb_report::fail($sformatf("%s: %0d abort packets sent for a duplicate", where, found.size()));
    side = side_of(twin.header_cycle, written, known);
    if (known && side == GONE && duplicate != 0)
      tb_report::fail($sformatf(
                      "%s: a copy taken %0d cycles after the completion write counted DUPLICATE",
                      where,
                      twin.header_cycle - written
                      ));
    if (known && side == LIVE && late != 0)
      tb_report::fail($sformatf(
                      "%s: a copy taken %0d cycles before the completion write counted SEQ_DROP",
                      where,
                      written - twin.header_cycle
                      ));
    if (duplicate != 0) tally[LIVE]++;
    else tally[GONE]++;
    expected[CNT_DUPLICATE]  = int'(duplicate);
    expected[CNT_SEQ_DROP]   = int'(late);
    expected[CNT_COMPLETION] = 1;
    check_rises(prior, later, expected, where);
  endfunction

  function void check_no_aborts(tb_coll coll, int log_start, string where);
    tb_packet found[$];
    aborts_out(coll, log_start, found);
    if (found.size() != 0)
      tb_report::fail($sformatf("%s: %0d abort packets sent", where, found.size()));
  endfunction
endclass
