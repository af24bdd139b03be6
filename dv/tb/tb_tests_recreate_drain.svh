// Communicators created again while their destroyed incarnation drains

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

  // A commit that does not wait completes within a command fetch, a completion write and
  // this many cycles of its doorbell.
  localparam int unsigned PROMPT_SLACK = 200;

  // the response of the last DESTROY write, 0 while the communicator was never destroyed
  longint unsigned destroyed_at;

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
        "recreate_drain_owed",
        "recreate_drain_late_commit",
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
      "recreate_drain_ahead": drain_ahead();
      "recreate_drain_owed": drain_owed();
      "recreate_drain_late_commit": drain_late_commit();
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
    destroyed_at = 0;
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
    destroyed_at = answered;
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

  // A commit that must not wait, either an ordinary one with nothing draining or the first
  // creation since reset
  task commit_now(tb_comm_cfg cc, string label);
    tb_expect ex;
    longint unsigned rung;
    commit(cc, label, ex, rung);
    env.wait_expects('{ex}, QUIET + 5000);
    check_commit(ex, rung, 1'b0, 0, 0, rung, label);
  endtask

  // The creation at the start of a round, which waits when an earlier round destroyed the
  // communicator. That destroy left no user behind.
  task first_creation(tb_comm_cfg cc, string label);
    tb_expect ex;
    longint unsigned rung;
    if (destroyed_at == 0) begin
      commit_now(cc, label);
      return;
    end
    commit(cc, label, ex, rung);
    env.wait_expects('{ex}, QUIET + 5000);
    check_commit(ex, rung, 1'b1, 0, destroyed_at, rung, label);
  endtask

  function longint unsigned prompt_bound();
    return longint'(cfg.read_latency + cfg.read_jitter + cfg.write_latency + PROMPT_SLACK);
  endfunction

  function longint unsigned written(tb_expect ex);
    return env.mem[0].cpl_write_cycle.exists(ex.tag) ? env.mem[0].cpl_write_cycle[ex.tag] :
        ex.done_cycle;
  endfunction

  // The commit's completion entry against the rule of creation. A creation after a destroy
  // waits until DRAIN_QUIET after the later of its arrival at the ring head and the end of
  // the old users, which ended between users_low and users_high. The arrival comes no
  // sooner than a read latency after the doorbell. The specification gives no latest cycle,
  // so we allow the prompt bound and twice DRAIN_QUIET, as a quiet time that is already
  // running may be restarted rather than cut short. A commit that does not wait is written
  // within the prompt bound of its doorbell. Cycles are printed from origin.
  function void check_commit(tb_expect ex, longint unsigned rung, bit waits,
                             longint unsigned users_low, longint unsigned users_high,
                             longint unsigned origin, string label);
    longint unsigned entry, earliest, latest;
    if (!ex.done) return;
    entry = written(ex);
    if (waits) begin
      earliest = later(rung + cfg.read_latency, users_low) + QUIET;
      latest   = later(rung, users_high) + prompt_bound() + 2 * QUIET;
    end else begin
      earliest = rung;
      latest   = rung + prompt_bound();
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
                      waits ? "the drain can have ended" : "its doorbell"
                      ));
    else if (entry > latest)
      tb_report::fail($sformatf(
                      "%s: the commit to %0d was written %0d cycles after %s",
                      label,
                      ex.gen,
                      entry - latest,
                      waits ? "twice DRAIN_QUIET past the prompt bound" : "its prompt bound"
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

  task close_round(tb_comm_cfg cc, string label);
    longint unsigned accepted, answered;
    destroy(cc.comm, accepted, answered);
    ports.check_engine(PAGES, BLOCKS, {label, " after the last destroy"});
  endtask

  // recreate_drain_behind

  // Communicator 197 is created with generation g, and the partner has its allreduce (g,
  // seq 0) live while ours is never posted. The partner's data reaches us 50 cycles after
  // our destroy, and our retry (rank 0, the communicator is invalid) reaches the partner
  // while its allreduce is live, so it resends after its holdoff. The partner is destroyed
  // 450 cycles after us and its abort packet follows. Once that destroy has finished, we post
  // a commit that creates the communicator again with g - k (k of 1, 64 and 127), so g is
  // ahead of the new generation. Latency is 250 cycles and DRAIN_QUIET 1,000.
  //
  // The commit waits until DRAIN_QUIET after its arrival, so all three packets find the
  // communicator invalid (INVALID_COMM and a retry for each data packet). Created at once,
  // the communicator would store the resend as ahead, and the next allreduce of generation g
  // would combine it. A commit to g then goes at once, and the new allreduce (g, seq 0)
  // against the peer model must give the right sum with nothing but COMPLETION counted.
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
    int found;

    first_creation(cc, {label, ", first creation"});
    if (tb_report::errors != 0) return;
    errors.count(0, 0, CNT_INVALID_COMM, invalid);
    first = env.transport.tx_log.size();

    // destroyed with the partner's data on its way
    destroy(cc.comm, accepted, answered);
    data = old_data(partner, 1'b0);
    send_at(data, accepted + 50);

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

    // created again behind g once the partner's destroy has finished
    while (tb_cycle < partner_gone + 30) @(posedge env.ctl.clk);
    cc.gen = (old_gen - step) & 8'hFF;
    commit(cc, label, creating, rung);
    errors.wait_taken('{data, resend, abort}, 5000);
    $display("DRAIN %s: old data, resend and abort headers at +%0d, +%0d and +%0d", label,
             data.header_cycle - accepted, resend.header_cycle - accepted,
             abort.header_cycle - accepted);
    env.wait_expects('{creating}, QUIET + 5000);
    check_commit(creating, rung, 1'b1, 0, answered, accepted, label);
    idle(50);
    found = retries_since(first, data, label);
    if (found != 2)
      tb_report::fail($sformatf(
                      "%s: %0d retries for the old data and its resend, expected 2", label, found));
    check_invalid(invalid, 3, {label, ", the old data, its resend and the partner's abort"});
    check_counters(cc.comm, want, {label, ", after the creation"});
    check_blocks(BLOCKS, {label, ", after the creation"});

    // no generation drains after the creation, so the commit to g goes at once
    cc.gen = old_gen;
    commit(cc, {label, ", commit to g"}, back, rung);
    env.wait_expects('{back}, QUIET + 5000);
    check_commit(back, rung, 1'b0, 0, 0, accepted, {label, ", commit to g"});

    // the new allreduce has the partner's old key and must have only the new inputs
    new_allreduce(cc, coll);
    finish_new(coll, label);
    idle(100);
    want[int'(CNT_COMPLETION)] = 1;
    check_counters(cc.comm, want, {label, ", after the new allreduce"});
    check_invalid(invalid, 3, {label, ", after the new allreduce"});
    close_round(cc, label);
  endtask

  // recreate_drain_ahead

  // Communicator 196 is created with generation g and has a 1 KiB allreduce live, whose
  // data the partner has refused. We destroy it at T. The partner's retry for our data
  // arrives at T + 300 and its own data at about T + 360. Our abort packet reaches the
  // partner at about T + 262, its abort packet comes back at about T + 516, and its software
  // destroys the communicator at T + 300. We then post a commit that creates the
  // communicator again with g + d (d of 1, 64 and 127), ahead of the destroyed generation.
  // It must still wait until DRAIN_QUIET (1,000) after its arrival, so the three late
  // packets count INVALID_COMM, and only the data gets a retry. The new allreduce must be
  // right with nothing but COMPLETION counted.
  task drain_ahead();
    int steps[3] = '{1, 64, 127};
    int gen = 150;
    start();
    foreach (steps[s]) begin
      ahead_round(make_comm(196, gen), steps[s]);
      if (tb_report::errors != 0) return;
      gen = (gen + 77) & 8'hFF;
    end
    errors.finish_all(20000);
  endtask

  task ahead_round(tb_comm_cfg cc, int step);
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
    int found;

    first_creation(cc, {label, ", first creation"});
    if (tb_report::errors != 0) return;
    old_allreduce(cc, label, raw);
    if (tb_report::errors != 0) return;
    errors.count(0, 0, CNT_INVALID_COMM, invalid);
    first = env.transport.tx_log.size();

    // destroyed, with the partner's late packets on their way
    destroy(cc.comm, accepted, answered);
    late.push_back(control_packet(cc, PKT_RETRY, old_gen, 0, ST_OK));
    late.push_back(old_data(partner, 1'b0));
    late.push_back(control_packet(cc, PKT_ABORT, old_gen, 0, ST_PEER_ABORT));
    send_at(late[0], accepted + 300);
    send_at(late[1], accepted + 100 + cfg.transport_latency + late[1].data.size());
    old_end(cc, raw, first, label, end_low, end_high, abort);
    if (abort == null) return;
    send_at(late[2], abort.last_tx_cycle + 2 * cfg.transport_latency + 4);

    // created again ahead once the partner's destroy has finished
    while (tb_cycle < accepted + 320) @(posedge env.ctl.clk);
    cc.gen = (old_gen + step) & 8'hFF;
    commit(cc, label, creating, rung);
    errors.wait_taken(late, 5000);
    $display("DRAIN %s: the partner's retry, data and abort headers at +%0d, +%0d and +%0d", label,
             late[0].header_cycle - accepted, late[1].header_cycle - accepted,
             late[2].header_cycle - accepted);
    env.wait_expects('{creating}, QUIET + 5000);
    check_commit(creating, rung, 1'b1, end_low, later(answered, end_high), accepted, label);
    if (!creating.done) return;
    idle(50);
    found = retries_since(first, late[1], label);
    if (found != 1)
      tb_report::fail($sformatf("%s: %0d retries for the old data, expected 1", label, found));
    check_invalid(invalid, 3, {label, ", the partner's retry, data and abort"});
    check_counters(cc.comm, want, {label, ", after the creation"});
    check_blocks(BLOCKS, {label, ", after the creation"});

    new_allreduce(cc, coll);
    finish_new(coll, label);
    idle(100);
    want[int'(CNT_COMPLETION)] = 1;
    check_counters(cc.comm, want, {label, ", after the new allreduce"});
    close_round(cc, label);
  endtask

  // recreate_drain_owed

  // Communicator 198 is created with generation g and has a 1 KiB allreduce live. Engine 0's
  // TX is held from just before the destroy until 600 cycles after it, so the destroyed
  // allreduce owes its abort packet that long. The partner's software destroys the
  // communicator 10 cycles after us, and its abort packet arrives 250 cycles later. A commit
  // posted right after our destroy creates it again with g and then with g + 100. It must
  // wait until DRAIN_QUIET (1,000) after our abort packet has left, which is later than the
  // commit's arrival. The partner's abort counts INVALID_COMM, and the new allreduce must be
  // right.
  task drain_owed();
    int steps[2] = '{0, 100};
    int gen = 70;
    start();
    foreach (steps[s]) begin
      owed_round(make_comm(198, gen), steps[s]);
      if (tb_report::errors != 0) return;
      gen = (gen + 33) & 8'hFF;
    end
    errors.finish_all(20000);
  endtask

  task owed_round(tb_comm_cfg cc, int step);
    string label = $sformatf("g %0d, g + %0d", cc.gen, step);
    int old_gen = cc.gen;
    int want[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    tb_raw_coll raw;
    tb_packet notice, abort;
    tb_expect creating;
    tb_coll coll;
    int unsigned invalid;
    longint unsigned accepted, answered, rung, end_low, end_high;
    int first;

    first_creation(cc, {label, ", first creation"});
    if (tb_report::errors != 0) return;
    old_allreduce(cc, label, raw);
    if (tb_report::errors != 0) return;
    errors.count(0, 0, CNT_INVALID_COMM, invalid);
    first = env.transport.tx_log.size();

    // destroyed with TX held, and created again at once
    env.transport.tx_hold[0] = 1'b1;
    destroy(cc.comm, accepted, answered);
    notice = control_packet(cc, PKT_ABORT, old_gen, 0, ST_ABORT_DESTROY);
    send_at(notice, accepted + 10 + 12 + cfg.transport_latency);
    cc.gen = (old_gen + step) & 8'hFF;
    commit(cc, label, creating, rung);
    while (tb_cycle < accepted + 600) @(posedge env.ctl.clk);
    env.transport.tx_hold[0] = 1'b0;
    old_end(cc, raw, first, label, end_low, end_high, abort);
    if (abort == null) return;
    errors.wait_taken('{notice}, 5000);
    $display("DRAIN %s: our abort packet left at +%0d, the partner's abort header at +%0d", label,
             abort.last_tx_cycle - accepted, notice.header_cycle - accepted);
    env.wait_expects('{creating}, 2 * QUIET + 5000);
    check_commit(creating, rung, 1'b1, end_low, later(answered, end_high), accepted, label);
    if (!creating.done) return;
    idle(50);
    check_invalid(invalid, 1, {label, ", the partner's abort"});
    check_counters(cc.comm, want, {label, ", after the creation"});

    new_allreduce(cc, coll);
    finish_new(coll, label);
    idle(100);
    want[int'(CNT_COMPLETION)] = 1;
    check_counters(cc.comm, want, {label, ", after the new allreduce"});
    close_round(cc, label);
  endtask

  // recreate_drain_late_commit

  // Communicator 195 is created with generation 90 and destroyed with a 1 KiB allreduce live.
  // The commit that creates it again with 90 is posted 3,000 cycles later, long after any
  // quiet time counted from the destroy would have passed, and must still wait DRAIN_QUIET
  // (1,000) after its own arrival. The new allreduce must be right. The communicator is then
  // destroyed and the engine reset, which forgets the destroyed incarnation, so the next
  // creation goes at once.
  task drain_late_commit();
    string label = "late commit";
    int want[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    tb_comm_cfg cc = make_comm(195, 90);
    tb_raw_coll raw;
    tb_packet abort;
    tb_expect creating;
    tb_coll coll;
    longint unsigned accepted, answered, rung, end_low, end_high;
    int first;
    start();
    first_creation(cc, {label, ", first creation"});
    if (tb_report::errors != 0) return;
    old_allreduce(cc, label, raw);
    if (tb_report::errors != 0) return;
    first = env.transport.tx_log.size();
    destroy(cc.comm, accepted, answered);
    old_end(cc, raw, first, label, end_low, end_high, abort);
    if (abort == null) return;

    // the creation, 3,000 cycles after the destroy
    while (tb_cycle < accepted + 3000) @(posedge env.ctl.clk);
    commit(cc, label, creating, rung);
    env.wait_expects('{creating}, QUIET + 5000);
    check_commit(creating, rung, 1'b1, end_low, later(answered, end_high), accepted, label);
    if (!creating.done) return;
    new_allreduce(cc, coll);
    finish_new(coll, label);
    idle(100);
    want[int'(CNT_COMPLETION)] = 1;
    check_counters(cc.comm, want, {label, ", after the new allreduce"});
    close_round(cc, label);
    if (tb_report::errors != 0) return;

    // a reset forgets the destroyed incarnation
    label = "after reset";
    start();
    cc.gen = 91;
    first_creation(cc, {label, ", creation"});
    if (tb_report::errors != 0) return;
    new_allreduce(cc, coll);
    finish_new(coll, label);
    idle(100);
    check_counters(cc.comm, want, {label, ", after the new allreduce"});
    errors.finish_all(20000);
  endtask

  // recreate_drain_running

  // Communicator 194 is created with generation 200 and committed to 250, so 200 drains, and
  // it is destroyed at once. A commit posted right after the destroy creates it again with
  // N (80, 40, 251 and 200). Whatever N, it waits until DRAIN_QUIET (1,000) after its
  // arrival, and old data of (200, seq 0) and (250, seq 0) that arrives meanwhile counts
  // INVALID_COMM with a retry of rank 0. The new incarnation starts with no generation
  // draining, so a commit to N + 100 then goes at once, although for N of 80, 40 and 251 it
  // would not be ahead of 200. The allreduce on N + 100 must be right.
  task drain_running();
    int news[4] = '{80, 40, 251, 200};
    start();
    foreach (news[i]) begin
      running_round(make_comm(194, 200), news[i]);
      if (tb_report::errors != 0) return;
    end
    errors.finish_all(20000);
  endtask

  task running_round(tb_comm_cfg cc, int created);
    string label = $sformatf("N %0d", created);
    int want[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    tb_peer partners[2];
    tb_packet late[$];
    tb_expect creating, moved;
    tb_coll coll;
    int unsigned invalid;
    longint unsigned accepted, answered, rung;
    int first;

    first_creation(cc, {label, ", creation with 200"});
    if (tb_report::errors != 0) return;
    partners[0] = old_partner(cc, 200, 0);
    cc.gen = 250;
    commit_now(cc, {label, ", commit to 250"});
    if (tb_report::errors != 0) return;
    partners[1] = old_partner(cc, 250, 0);

    // destroyed while 200 drains, created again with N, and the old data while it waits
    errors.count(0, 0, CNT_INVALID_COMM, invalid);
    first = env.transport.tx_log.size();
    destroy(cc.comm, accepted, answered);
    cc.gen = created;
    commit(cc, label, creating, rung);
    foreach (partners[i]) begin
      late.push_back(old_data(partners[i], 1'b0));
      send_at(late[i], rung + 300 + i);
    end
    errors.wait_taken(late, 5000);
    env.wait_expects('{creating}, QUIET + 5000);
    check_commit(creating, rung, 1'b1, 0, answered, accepted, label);
    if (!creating.done) return;
    $display("DRAIN %s: old data of 200 and 250 headers at +%0d and +%0d", label,
             late[0].header_cycle - accepted, late[1].header_cycle - accepted);
    idle(50);
    foreach (late[i]) begin
      int found = retries_since(first, late[i], label);
      if (found != 1)
        tb_report::fail(
            $sformatf("%s: %0d retries for %s, expected 1", label, found, hdr_string(late[i].hdr)));
    end
    check_invalid(invalid, 2, {label, ", old data while the commit waits"});
    check_counters(cc.comm, want, {label, ", after the creation"});
    check_blocks(BLOCKS, {label, ", after the creation"});

    // nothing drains after the creation
    cc.gen = (created + 100) & 8'hFF;
    commit_now(cc, $sformatf("%s, commit to %0d", label, cc.gen));
    new_allreduce(cc, coll);
    finish_new(coll, label);
    idle(100);
    want[int'(CNT_COMPLETION)] = 1;
    check_counters(cc.comm, want, {label, ", after the new allreduce"});
    close_round(cc, label);
  endtask
endclass
