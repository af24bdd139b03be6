// Communicators created again while the generations of their destroyed incarnation drain

class tb_tests_recreate_drain;
  tb_env env;
  tb_cfg cfg;
  tb_tests_ports ports;
  tb_tests_errors errors;

  localparam int PAGES = 256;
  localparam int BLOCKS = 64;
  localparam int PARTNER = PEER_BASE + 1;
  localparam bit [31:0] QUIET = 32'd1000;
  localparam int unsigned PARTNER_HOLDOFF = 64;

  // The specification gives no cycle at which a held commit goes once its drain has ended,
  // so the test allows this much for the timer, the decision and the completion write.
  localparam int unsigned WAIT_SLACK = 500;

  // A commit that goes ahead completes within a command fetch, a completion write and this
  // many cycles of its doorbell, or this soon after the last old context ends.
  localparam int unsigned PROMPT_SLACK = 200;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    ports = new(env);
    errors = ports.errors;
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "recreate_drain_behind",
        "recreate_drain_ahead",
        "recreate_drain_ahead_held",
        "recreate_drain_commit_back",
        "recreate_drain_running"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_recreate_drain tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "recreate_drain_behind": drain_behind();
      "recreate_drain_ahead": drain_ahead(1'b0);
      "recreate_drain_ahead_held": drain_ahead(1'b1);
      "recreate_drain_commit_back": drain_commit_back();
      "recreate_drain_running": drain_running();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  // common steps

  task idle(int unsigned cycles);
    repeat (cycles) @(posedge env.ctl.clk);
  endtask

  task start();
    errors.start(1, 6, 8);
    env.sb.allow_unknown_packets = 1'b1;
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    env.sw[0].reg_write(REG_DRAIN_QUIET, QUIET);
  endtask

  // engine 0 at rank 0 of two, 1 KiB chunks, two buffers, the whole pool as quota
  function tb_comm_cfg make_comm(int comm, int gen);
    tb_comm_cfg cc = errors.peer_comm(comm, 2, 0);
    cc.chunk_code = 0;
    cc.window = 2;
    cc.quota = 64;
    cc.gen = gen & 8'hFF;
    return cc;
  endfunction

  static function longint unsigned later(longint unsigned a, longint unsigned b);
    return a > b ? a : b;
  endfunction

  task counters(int comm, output int unsigned values[8]);
    for (int i = 0; i < 8; i++) errors.count(0, comm, cnt_idx_e'(i), values[i]);
  endtask

  static function string counter_name(int index);
    cnt_idx_e counter = cnt_idx_e'(index);
    string name = counter.name();
    return name.substr(4, name.len() - 1);
  endfunction

  static function string counter_string(int unsigned values[8]);
    string text = "";
    for (int i = 0; i < 8; i++)
    text = {text, $sformatf("%s%s %0d", i == 0 ? "" : " ", counter_name(i), values[i])};
    return text;
  endfunction

  // the communicator's eight counters against the expected values
  task check_counters(int comm, int want[8], string when);
    int unsigned seen[8];
    counters(comm, seen);
    foreach (want[i]) begin
      if (seen[i] != want[i]) begin
        tb_report::fail($sformatf(
                        "%s: counter %s reads %0d, expected %0d (%s)",
                        when,
                        counter_name(
                            i
                        ),
                        seen[i],
                        want[i],
                        counter_string(
                            seen
                        )
                        ));
        return;
      end
    end
  endtask

  task check_invalid(int unsigned baseline, int rise, string when);
    int unsigned value;
    errors.count(0, 0, CNT_INVALID_COMM, value);
    if (value - baseline != rise)
      tb_report::fail($sformatf(
                      "%s: INVALID_COMM rose by %0d, expected %0d", when, value - baseline, rise));
  endtask

  task check_blocks(int blocks, string when);
    bit [31:0] value;
    env.sw[0].reg_read(tb_tests_errors::REG_FREE_COUNT, value);
    if (int'(value[22:16]) != blocks)
      tb_report::fail($sformatf("%s: %0d pool blocks free, expected %0d", when, value[22:16], blocks
                      ));
  endtask

  // DESTROY on engine 0. The write's acceptance and its response bound the instant at which
  // the destroy took effect.
  task destroy(int comm, output longint unsigned accepted, output longint unsigned answered);
    bit [31:0] status;
    if (tb_cov::current != null) tb_cov::current.destroyed(0, comm);
    env.sw[0].reg_write(REG_COMM_ID, 32'(comm));
    env.sw[0].reg_write(REG_COMM_CMD, 32'(COMM_CMD_DESTROY));
    answered = tb_cycle;
    accepted = env.axil[0].accepted_at;
    env.sw[0].wait_comm_idle(status);
    erm_dpi_destroy(env.sw[0].model, comm);
  endtask

  // SHADOW and COMMIT to cc.gen, with the cycle the doorbell was accepted
  task commit(tb_comm_cfg cc, string label, output tb_expect ex, output longint unsigned rung);
    tb_expect list[$];
    errors.commit_peer(cc, list);
    ex   = list[0];
    rung = env.axil[0].accepted_at;
    if (ex.allowed[0] != ST_OK)
      tb_report::fail($sformatf("testbench: the model refuses the commit to %0d, %s", cc.gen, label
                      ));
  endtask

  // a commit with nothing draining and no old context, so within the usual bound
  task commit_now(tb_comm_cfg cc, string label);
    tb_expect ex;
    longint unsigned rung;
    commit(cc, label, ex, rung);
    env.wait_expects('{ex}, QUIET + 5000);
    check_commit(ex, rung, 1'b0, 0, 0, 0, 0, rung, label);
  endtask

  function longint unsigned prompt_bound();
    return longint'(cfg.read_latency + cfg.read_jitter + cfg.write_latency + PROMPT_SLACK);
  endfunction

  function longint unsigned written(tb_expect ex);
    return env.mem[0].cpl_write_cycle.exists(ex.tag) ? env.mem[0].cpl_write_cycle[ex.tag] :
        ex.done_cycle;
  endfunction

  // The commit's completion entry against the drain rule. One that waits for the drain is
  // written no sooner than DRAIN_QUIET after quiet_low, the earliest that the later of the
  // destroy and the end of the old users can have been, and at most WAIT_SLACK after
  // DRAIN_QUIET from quiet_high, the latest. One that does not wait still waits for the old
  // contexts (ended between users_low and users_high) and is then written promptly. Cycles
  // are printed from origin.
  function void check_commit(tb_expect ex, longint unsigned rung, bit waits,
                             longint unsigned quiet_low, longint unsigned quiet_high,
                             longint unsigned users_low, longint unsigned users_high,
                             longint unsigned origin, string label);
    longint unsigned entry, earliest, latest;
    if (!ex.done) return;
    entry = written(ex);
    if (waits) begin
      earliest = quiet_low + QUIET;
      latest   = later(rung + prompt_bound(), quiet_high + QUIET + WAIT_SLACK);
    end else begin
      earliest = later(users_low, rung);
      latest   = later(rung + prompt_bound(), users_high + PROMPT_SLACK);
      if (quiet_low != 0 && latest >= quiet_low + QUIET)
        tb_report::fail(
            $sformatf("testbench: %s, a prompt commit and one held by the drain end alike", label));
    end
    $display("DRAIN %s: commit to %0d rung at +%0d, written at +%0d (%s, allowed +%0d to +%0d)",
             label, ex.gen, longint'(rung) - longint'(origin), longint'(entry) - longint'(origin),
             waits ? "waits for the drain" : "goes ahead", longint'(earliest) - longint'(origin),
             longint'(latest) - longint'(origin));
    if (ex.seen.status != ST_OK) return;
    if (entry < earliest)
      tb_report::fail($sformatf(
                      "%s: the commit to %0d was written %0d cycles before %s",
                      label,
                      ex.gen,
                      earliest - entry,
                      waits ? "the drain can have ended" : "the old context ended"
                      ));
    else if (entry > latest)
      tb_report::fail($sformatf(
                      "%s: the commit to %0d was written %0d cycles after %s",
                      label,
                      ex.gen,
                      entry - latest,
                      waits ? "the drain's end and the allowance" : "its prompt bound"
                      ));
  endfunction

  // packets of engine 0

  function tb_packet find_sent(int first, pkt_type_e kind, int comm, int gen, int seq);
    for (int i = first; i < env.transport.tx_log.size(); i++) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src == 0 && pkt.hdr.pkt_type == kind && int'(pkt.hdr.comm) == comm &&
          int'(pkt.hdr.gen) == gen && int'(pkt.hdr.seq) == seq)
        return pkt;
    end
    return null;
  endfunction

  task wait_sent(int first, pkt_type_e kind, int comm, int gen, int seq, int unsigned limit,
                 string what, output tb_packet pkt);
    longint unsigned start_cycle = tb_cycle;
    pkt = find_sent(first, kind, comm, gen, seq);
    while (pkt == null) begin
      if (tb_cycle - start_cycle > limit) begin
        tb_report::fail($sformatf("%s never left", what));
        return;
      end
      @(posedge env.ctl.clk);
      pkt = find_sent(first, kind, comm, gen, seq);
    end
  endtask

  // Engine 0's retries since TX log index first for data like pkt. Each must copy its key and
  // type fields, carry rank 0 (the communicator is invalid) and go back to the partner.
  function int retries_since(int first, tb_packet pkt, string label);
    int found = 0;
    for (int i = first; i < env.transport.tx_log.size(); i++) begin
      tb_packet seen = env.transport.tx_log[i];
      erm_hdr_t want = pkt.hdr;
      if (seen.src != 0 || seen.hdr.pkt_type != PKT_RETRY || seen.hdr.comm != pkt.hdr.comm ||
          seen.hdr.gen != pkt.hdr.gen || seen.hdr.seq != pkt.hdr.seq)
        continue;
      found++;
      want.pkt_type = PKT_RETRY;
      want.flags = '0;
      want.payload_bytes = '0;
      want.src_rank = '0;
      if (seen.hdr != want || seen.dst != pkt.src)
        tb_report::fail($sformatf(
                        "%s: retry %s towards %0d, expected %s towards %0d",
                        label,
                        hdr_string(
                            seen.hdr
                        ),
                        seen.dst,
                        hdr_string(
                            want
                        ),
                        pkt.src
                        ));
    end
    return found;
  endfunction

  // engine 0 sent no retry or abort packet since TX log index first
  function void check_no_reply(int first, string label);
    for (int i = first; i < env.transport.tx_log.size(); i++) begin
      tb_packet seen = env.transport.tx_log[i];
      if (seen.src == 0 && seen.hdr.pkt_type != PKT_DATA)
        tb_report::fail($sformatf("%s: engine 0 answered with %s", label, hdr_string(seen.hdr)));
    end
  endfunction

  // the old incarnation on the partner's side

  // The partner's half of an old 1 KiB allreduce, played from a model of its own that never
  // goes on the transport, so its packets carry inputs that the new collective does not have.
  function tb_peer old_partner(tb_comm_cfg cc, int gen, int seq);
    tb_peer partner = new(cfg, env.transport);
    chandle model = erm_dpi_coll_new(
        2,
        1024,
        cc.window,
        cc.hd_threshold,
        1024,
        int'(DT_FP32),
        int'(OP_SUM),
        0,
        0,
        cc.comm,
        gen,
        seq
    );
    for (int rank = 0; rank < 2; rank++) erm_dpi_coll_fill(model, rank, int'($urandom), 0);
    partner.setup(model, 0, 0);
    return partner;
  endfunction

  function tb_packet old_data(tb_peer partner, bit resend);
    return partner.make_packet(partner.in_index[tb_peer::step_key(1, 0)], resend);
  endfunction

  function tb_packet control_packet(tb_comm_cfg cc, pkt_type_e kind, int gen, int seq,
                                    status_e reason);
    tb_packet pkt = new();
    erm_hdr_t hdr = '0;
    hdr.pkt_type = kind;
    hdr.comm = comm_id_t'(cc.comm);
    hdr.gen = gen_t'(gen);
    hdr.seq = seq_t'(seq);
    if (kind == PKT_RETRY) begin
      hdr.step  = step_t'(1);
      hdr.dtype = DT_FP32;
      hdr.op    = OP_SUM;
    end else begin
      hdr.reason = 8'(reason);
    end
    hdr.src_rank = rank_t'(1);
    pkt.src = PARTNER;
    pkt.set_header(hdr);
    return pkt;
  endfunction

  // the partner's packet, ready on the transport at the given cycle
  function void send_at(tb_packet pkt, longint unsigned ready);
    longint unsigned now = tb_cycle;
    env.transport.inject(pkt, 0, ready > now ? int'(ready - now) : 1);
  endfunction

  // our side of an old incarnation

  // A 1 KiB allreduce admitted on engine 0 with a silent partner, so it sends its data and
  // waits. The destroy will end it with ABORT_DESTROY.
  task old_allreduce(tb_comm_cfg cc, string label, output tb_raw_coll raw);
    erm_cmd_t cmds[$];
    tb_expect list[$];
    tb_packet sent;
    int first = env.transport.tx_log.size();
    raw = errors.prepare_raw(cc, 1024);
    cmds.push_back(raw.cmd);
    errors.post_batch(0, cc.ring, cmds, list);
    raw.ex = list[0];
    raw.ex.allowed = '{ST_ABORT_DESTROY};
    errors.wait_live(0, 1, 5000);
    wait_sent(first, PKT_DATA, cc.comm, cc.gen, raw.ex.seq, 5000, {label, ": the old data packet"},
              sent);
  endtask

  // The destroyed allreduce has ended once its completion is posted and its abort packet has
  // left. Its last TX beat is the earliest end, and the later of that beat and the entry's
  // write the latest.
  task old_end(tb_comm_cfg cc, tb_raw_coll raw, int first, string label,
               output longint unsigned low, output longint unsigned high, output tb_packet abort);
    env.wait_expects('{raw.ex}, 5000);
    wait_sent(first, PKT_ABORT, cc.comm, raw.ex.gen, raw.ex.seq, 5000, {
              label, ": the destroyed allreduce's abort packet"}, abort);
    low  = 0;
    high = 0;
    if (abort == null || !raw.ex.done) return;
    if (abort.hdr.reason != 8'(ST_ABORT_DESTROY) || abort.hdr.src_rank != 0 || abort.dst != PARTNER)
      tb_report::fail($sformatf(
                      "%s: abort packet %s towards %0d, expected reason %0d, rank 0, towards %0d",
                      label,
                      hdr_string(
                          abort.hdr
                      ),
                      abort.dst,
                      ST_ABORT_DESTROY,
                      PARTNER
                      ));
    low  = abort.last_tx_cycle;
    high = later(low, written(raw.ex));
  endtask

  // the new collective

  // A 1 KiB allreduce of the new incarnation against the peer model, which sends its data
  // once it has seen ours.
  task new_allreduce(tb_comm_cfg cc, output tb_coll coll);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 1024);
    env.post_member(cc, coll, 0);
    env.peer.setup(coll.model, cc.peer_rank, 0);
  endtask

  task finish_new(tb_coll coll, string label);
    env.wait_expects('{coll.expects[0]}, 20000);
    if (coll.expects[0].done && env.peer.missing_sends() != 0)
      tb_report::fail(
          $sformatf("%s: %0d sends of the new allreduce never seen", label, env.peer.missing_sends()
          ));
    env.peer.model = null;
  endtask

  // destroyed at the end of a round, and left to drain before the next
  task close_round(tb_comm_cfg cc, string label);
    longint unsigned accepted, answered;
    destroy(cc.comm, accepted, answered);
    ports.check_engine(PAGES, BLOCKS, {label, " after the last destroy"});
    idle(QUIET + WAIT_SLACK);
  endtask

  // recreate_drain_behind

  // Communicator 197 is created with generation g, and the partner has its allreduce (g,
  // seq 0) live while ours is never posted. We destroy the communicator and post at once a
  // commit that creates it again with g - k (k of 1, 64 and 127), so g is ahead of the new
  // generation. The partner's data reaches us 50 cycles after the destroy, and our retry
  // (rank 0, the communicator is invalid) reaches the partner while its allreduce is live,
  // so it resends after its holdoff. The partner is destroyed 450 cycles after us and sends
  // its abort packet then. Latency is 250 cycles and DRAIN_QUIET 1,000.
  //
  // The commit is held until DRAIN_QUIET after the destroy, so all three packets find the
  // communicator invalid (INVALID_COMM and a retry for each data packet). Were it created at
  // once, the resend would be stored as ahead and later combined. A commit to g then goes at
  // once, and the new allreduce (g, seq 0) against the peer model must give the right sum
  // with nothing but COMPLETION counted.
  task drain_behind();
    int steps[3] = '{1, 64, 127};
    int gen = 20;
    start();
    foreach (steps[s]) begin
      behind_round(make_comm(197, gen), steps[s]);
      if (tb_report::errors != 0) return;
      gen = (gen + 90) & 8'hFF;
    end
    errors.finish_all(20000);
  endtask

  task behind_round(tb_comm_cfg cc, int step);
    string label = $sformatf("g %0d, g - %0d", cc.gen, step);
    int old_gen = cc.gen;
    int want[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    tb_peer partner = old_partner(cc, old_gen, 0);
    tb_packet data, resend, retry, abort;
    tb_expect creating, back;
    tb_coll coll;
    int unsigned invalid;
    longint unsigned accepted, answered, rung, partner_gone;
    int first;

    commit_now(cc, {label, ", first creation"});
    if (tb_report::errors != 0) return;
    errors.count(0, 0, CNT_INVALID_COMM, invalid);
    first = env.transport.tx_log.size();

    // destroyed, created again behind g, and the partner's data on its way
    destroy(cc.comm, accepted, answered);
    data = old_data(partner, 1'b0);
    send_at(data, accepted + 50);
    cc.gen = (old_gen - step) & 8'hFF;
    commit(cc, label, creating, rung);

    // our retry reaches the live partner, which resends, and the partner's destroy follows
    partner_gone = accepted + 450;
    wait_sent(first, PKT_RETRY, cc.comm, old_gen, 0, 5000, {label, ": the retry for the data"},
              retry);
    if (retry == null) return;
    if (retry.last_tx_cycle + cfg.transport_latency + PARTNER_HOLDOFF >= partner_gone) begin
      tb_report::fail($sformatf(
                      "testbench: %s, the retry reaches the partner %0d cycles after the destroy",
                      label,
                      retry.last_tx_cycle + cfg.transport_latency - accepted
                      ));
      return;
    end
    resend = old_data(partner, 1'b1);
    send_at(resend, retry.last_tx_cycle + 2 * cfg.transport_latency + PARTNER_HOLDOFF);
    abort = control_packet(cc, PKT_ABORT, old_gen, 0, ST_ABORT_DESTROY);
    send_at(abort, partner_gone + 12 + cfg.transport_latency);
    errors.wait_taken('{data, resend, abort}, 5000);
    $display("DRAIN %s: old data, resend and abort headers at +%0d, +%0d and +%0d", label,
             data.header_cycle - accepted, resend.header_cycle - accepted,
             abort.header_cycle - accepted);

    // the creation waits for the drain
    env.wait_expects('{creating}, QUIET + 5000);
    check_commit(creating, rung, 1'b1, accepted, answered, 0, 0, accepted, label);
    idle(50);
    if (retries_since(first, data, label) != 2)
      tb_report::fail($sformatf(
                      "%s: %0d retries for the old data and its resend, expected 2",
                      label,
                      retries_since(
                          first, data, label
                      )
                      ));
    check_invalid(invalid, 3, {label, ", the old data, its resend and the partner's abort"});
    check_counters(cc.comm, want, {label, ", after the creation"});
    check_blocks(BLOCKS, {label, ", after the creation"});

    // g is ahead of the new generation and nothing drains, so the commit to it goes at once
    cc.gen = old_gen;
    commit(cc, {label, ", commit to g"}, back, rung);
    env.wait_expects('{back}, QUIET + 5000);
    check_commit(back, rung, 1'b0, 0, 0, 0, 0, accepted, {label, ", commit to g"});

    // the new allreduce has the old one's key and must have only the new inputs
    new_allreduce(cc, coll);
    finish_new(coll, label);
    idle(100);
    want[int'(CNT_COMPLETION)] = 1;
    check_counters(cc.comm, want, {label, ", after the new allreduce"});
    check_invalid(invalid, 3, {label, ", after the new allreduce"});
    close_round(cc, label);
  endtask

  // recreate_drain_ahead, recreate_drain_ahead_held

  // Communicator 196 is created with generation g and has a 1 KiB allreduce live with a
  // silent partner. A commit posted right after the destroy creates it again with g + d (d
  // of 1, 64 and 127), ahead of the destroyed generation, which is the only one undrained.
  // It must wait for the old allreduce to end and then go at once, long before DRAIN_QUIET
  // (1,000) has passed. In recreate_drain_ahead_held, engine 0's TX is held from just before
  // the destroy until 400 cycles after it, so the old allreduce owes its abort packet that
  // long and the commit must wait for it. The partner's data of the old allreduce, its retry
  // for our send and its abort packet then arrive and must each count STALE_DROP with no
  // reply and no pool block, and the new allreduce must be right.
  task drain_ahead(bit held);
    int steps[3] = '{1, 64, 127};
    int gen = 150;
    start();
    foreach (steps[s]) begin
      ahead_round(make_comm(196, gen), steps[s], held);
      if (tb_report::errors != 0) return;
      gen = (gen + 77) & 8'hFF;
    end
    errors.finish_all(20000);
  endtask

  task ahead_round(tb_comm_cfg cc, int step, bit held);
    string label = $sformatf("g %0d, g + %0d", cc.gen, step);
    int old_gen = cc.gen;
    int want[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    tb_peer partner = old_partner(cc, old_gen, 0);
    tb_raw_coll raw;
    tb_packet late[$];
    tb_packet abort;
    tb_expect creating;
    tb_coll coll;
    int unsigned invalid;
    longint unsigned accepted, answered, rung, end_low, end_high;
    int first;

    commit_now(cc, {label, ", first creation"});
    if (tb_report::errors != 0) return;
    old_allreduce(cc, label, raw);
    if (tb_report::errors != 0) return;

    // destroyed, with TX held if asked, and created again ahead at once
    first = env.transport.tx_log.size();
    env.transport.tx_hold[0] = held;
    destroy(cc.comm, accepted, answered);
    cc.gen = (old_gen + step) & 8'hFF;
    commit(cc, label, creating, rung);
    if (held) begin
      while (tb_cycle < accepted + 400) @(posedge env.ctl.clk);
      env.transport.tx_hold[0] = 1'b0;
    end
    old_end(cc, raw, first, label, end_low, end_high, abort);
    env.wait_expects('{creating}, 5000);
    check_commit(creating, rung, 1'b0, later(accepted, end_low), 0, end_low, end_high, accepted,
                 label);
    if (!creating.done) return;

    // the old incarnation's late packets
    errors.count(0, 0, CNT_INVALID_COMM, invalid);
    first = env.transport.tx_log.size();
    late.push_back(old_data(partner, 1'b0));
    late.push_back(control_packet(cc, PKT_RETRY, old_gen, 0, ST_OK));
    late.push_back(control_packet(cc, PKT_ABORT, old_gen, 0, ST_PEER_ABORT));
    foreach (late[i]) send_at(late[i], tb_cycle + 20 + i);
    errors.wait_taken(late, 5000);
    idle(100);
    want[int'(CNT_STALE_DROP)] = 3;
    check_counters(cc.comm, want, {label, ", with the old packets in"});
    check_invalid(invalid, 0, {label, ", after the creation"});
    check_blocks(BLOCKS, {label, ", with the old packets in"});
    check_no_reply(first, label);

    new_allreduce(cc, coll);
    finish_new(coll, label);
    idle(100);
    want[int'(CNT_COMPLETION)] = 1;
    check_counters(cc.comm, want, {label, ", after the new allreduce"});
    close_round(cc, label);
  endtask

  // recreate_drain_commit_back

  // Communicator 195 is destroyed at generation g with an allreduce live and created again
  // at once with g + 100, ahead of g, so the creation waits only for that allreduce. A commit
  // to g + 120 (120 ahead of g) goes at once as well. A commit to g + 200 is 80 ahead of the
  // active generation but would put g 56 ahead of it, so it must wait until g has drained,
  // which is DRAIN_QUIET (1,000) after the destroy at the earliest. The partner's old data of
  // generation g arrives while it waits and must count STALE_DROP, where it would be stored
  // as ahead after the commit. The allreduce on g + 200 must then be right.
  task drain_commit_back();
    int gens[2] = '{100, 200};
    start();
    foreach (gens[i]) begin
      commit_back_round(make_comm(195, gens[i]));
      if (tb_report::errors != 0) return;
    end
    errors.finish_all(20000);
  endtask

  task commit_back_round(tb_comm_cfg cc);
    string label = $sformatf("g %0d", cc.gen);
    int old_gen = cc.gen;
    int want[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    tb_peer partner = old_partner(cc, old_gen, 0);
    tb_raw_coll raw;
    tb_packet late, abort;
    tb_expect creating, passing, back;
    tb_coll coll;
    longint unsigned accepted, answered, rung, end_low, end_high, passing_rung, back_rung;
    longint unsigned quiet_high;
    int first;

    commit_now(cc, {label, ", first creation"});
    if (tb_report::errors != 0) return;
    old_allreduce(cc, label, raw);
    if (tb_report::errors != 0) return;

    // created again 100 ahead, then 120 ahead of g
    first = env.transport.tx_log.size();
    destroy(cc.comm, accepted, answered);
    cc.gen = (old_gen + 100) & 8'hFF;
    commit(cc, {label, ", creation at g + 100"}, creating, rung);
    old_end(cc, raw, first, label, end_low, end_high, abort);
    env.wait_expects('{creating}, 5000);
    check_commit(creating, rung, 1'b0, later(accepted, end_low), 0, end_low, end_high, accepted, {
                 label, ", creation at g + 100"});
    if (!creating.done) return;
    cc.gen = (old_gen + 120) & 8'hFF;
    commit(cc, {label, ", commit to g + 120"}, passing, passing_rung);
    env.wait_expects('{passing}, QUIET + 5000);
    check_commit(passing, passing_rung, 1'b0, later(accepted, end_low), 0, 0, 0, accepted, {
                 label, ", commit to g + 120"});
    if (!passing.done) return;

    // the commit that would put g ahead again, and g's late data while it waits
    cc.gen = (old_gen + 200) & 8'hFF;
    commit(cc, {label, ", commit to g + 200"}, back, back_rung);
    if (back_rung + 400 >= later(accepted, end_low) + QUIET) begin
      tb_report::fail($sformatf(
                      "testbench: %s, the commit to g + 200 was rung %0d cycles after the destroy",
                      label,
                      back_rung - accepted
                      ));
      return;
    end
    while (!back.done && tb_cycle < back_rung + 300) @(posedge env.ctl.clk);
    first = env.transport.tx_log.size();
    late  = old_data(partner, 1'b0);
    send_at(late, tb_cycle + 10);
    errors.wait_taken('{late}, 5000);
    env.wait_expects('{back}, QUIET + 5000);
    quiet_high = later(later(answered, end_high), later(written(creating), written(passing)));
    check_commit(back, back_rung, 1'b1, later(accepted, end_low), quiet_high, 0, 0, accepted, {
                 label, ", commit to g + 200"});
    $display("DRAIN %s: old data header at +%0d", label, late.header_cycle - accepted);
    idle(100);
    want[int'(CNT_STALE_DROP)] = 1;
    check_counters(cc.comm, want, {label, ", after g's late data"});
    check_blocks(BLOCKS, {label, ", after g's late data"});
    check_no_reply(first, label);

    new_allreduce(cc, coll);
    finish_new(coll, label);
    idle(100);
    want[int'(CNT_COMPLETION)] = 1;
    check_counters(cc.comm, want, {label, ", after the new allreduce"});
    close_round(cc, label);
  endtask

  // recreate_drain_running

  // Communicator 194 is created with generation 200 and committed to 250, so 200 drains,
  // and it is destroyed at once, with 250 active. It is created again with N: 80 (86 ahead
  // of 250 but 136 ahead of 200), 200 and 250 must wait for the drain, DRAIN_QUIET (1,000)
  // after the destroy, while 40 and 251, ahead of both, go at once. Old data of (200, seq
  // 0) and (250, seq 0) then arrives, after the creation where it goes at once and while the
  // commit waits otherwise. It must count STALE_DROP after the creation, and INVALID_COMM
  // with a retry of rank 0 while the communicator is invalid. Created at once, 80 would have
  // stored 200's packet as ahead, and 200 and 250 would have stored 250's.
  task drain_running();
    int news[5] = '{80, 40, 200, 251, 250};
    start();
    foreach (news[i]) begin
      running_round(make_comm(194, 200), news[i]);
      if (tb_report::errors != 0) return;
    end
    errors.finish_all(20000);
  endtask

  task running_round(tb_comm_cfg cc, int created);
    string label = $sformatf("N %0d", created);
    bit waits = !(gen_ahead(200, created) && gen_ahead(250, created));
    int want[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    tb_peer partners[2];
    tb_packet late[$];
    tb_expect creating, moved;
    tb_coll coll;
    int unsigned invalid;
    longint unsigned accepted, answered, rung, moved_rung;
    int first;

    commit_now(cc, {label, ", first creation"});
    if (tb_report::errors != 0) return;
    partners[0] = old_partner(cc, 200, 0);
    cc.gen = 250;
    commit(cc, {label, ", commit to 250"}, moved, moved_rung);
    env.wait_expects('{moved}, QUIET + 5000);
    check_commit(moved, moved_rung, 1'b0, 0, 0, 0, 0, moved_rung, {label, ", commit to 250"});
    if (!moved.done) return;
    partners[1] = old_partner(cc, 250, 0);

    // destroyed while 200 drains, and created again with N
    errors.count(0, 0, CNT_INVALID_COMM, invalid);
    first = env.transport.tx_log.size();
    destroy(cc.comm, accepted, answered);
    cc.gen = created;
    commit(cc, label, creating, rung);
    while (!creating.done && tb_cycle < rung + 300) @(posedge env.ctl.clk);
    foreach (partners[i]) begin
      late.push_back(old_data(partners[i], 1'b0));
      send_at(late[i], tb_cycle + 10 + i);
    end
    errors.wait_taken(late, 5000);
    env.wait_expects('{creating}, QUIET + 5000);
    check_commit(creating, rung, waits, accepted, answered, 0, 0, accepted, label);
    if (!creating.done) return;
    $display("DRAIN %s: old data of 200 and 250 headers at +%0d and +%0d", label,
             late[0].header_cycle - accepted, late[1].header_cycle - accepted);
    idle(100);
    if (waits) begin
      foreach (late[i]) begin
        int found = retries_since(first, late[i], label);
        if (found != 1)
          tb_report::fail(
              $sformatf("%s: %0d retries for %s, expected 1", label, found, hdr_string(late[i].hdr)
              ));
      end
      check_invalid(invalid, 2, {label, ", old data while the commit waits"});
    end else begin
      want[int'(CNT_STALE_DROP)] = 2;
      check_no_reply(first, label);
      check_invalid(invalid, 0, {label, ", old data after the creation"});
    end
    check_counters(cc.comm, want, {label, ", with the old data in"});
    check_blocks(BLOCKS, {label, ", with the old data in"});

    new_allreduce(cc, coll);
    finish_new(coll, label);
    idle(100);
    want[int'(CNT_COMPLETION)] = 1;
    check_counters(cc.comm, want, {label, ", after the new allreduce"});
    close_round(cc, label);
  endtask

  static function bit gen_ahead(int from, int to);
    int distance = (to - from) & 8'hFF;
    return distance >= 1 && distance <= 127;
  endfunction
endclass
