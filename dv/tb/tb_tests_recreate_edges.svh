// Communicators created again at the edges of the generation window, counters around a
// destroy, and a late packet of an incarnation that is gone
class tb_tests_recreate_edges;
  tb_env env;
  tb_cfg cfg;
  tb_tests_ports ports;
  tb_tests_errors errors;

  localparam int PAGES = 256;
  localparam int BLOCKS = 64;
  localparam int PARTNER = PEER_BASE + 1;
  localparam bit [31:0] DRAIN_SHORT = 32'd500;

  // how the communicator comes back in recreate_gen_edges
  localparam int AHEAD_DESTROY = 0;
  localparam int AHEAD_COMMIT = 1;
  localparam int BEHIND_128 = 2;
  localparam int BEHIND_1 = 3;

  // packets of the counter sweep, by what a valid communicator does with them
  localparam int KIND_REFUSED = 0;
  localparam int KIND_FINISHED = 1;
  localparam int KIND_STALE = 2;
  localparam int SWEEP_TRIALS = 9;
  localparam int unsigned SETTLE = 2000;

  // the late packet's generation, and when the partner sends it after our destroy
  localparam int LATE_GEN = 131;
  localparam int unsigned PARTNER_SENDS = 116;

  // sweep totals over every trial, and the trials whose ABORT count rose after the instant
  int valid_total;
  int invalid_total;
  string abort_moves[$];

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    ports = new(env);
    errors = ports.errors;
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "recreate_gen_edges",
        "destroy_counters_sweep",
        "destroy_counters_live",
        "recreate_late_packet"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_recreate_edges tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "recreate_gen_edges": gen_edges();
      "destroy_counters_sweep": counters_sweep(1'b0);
      "destroy_counters_live": counters_sweep(1'b1);
      "recreate_late_packet": late_packet();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  // common steps

  task idle(int unsigned cycles);
    repeat (cycles) @(posedge env.ctl.clk);
  endtask

  task counters(int e, int comm, output int unsigned values[8]);
    for (int i = 0; i < 8; i++) errors.count(e, comm, cnt_idx_e'(i), values[i]);
  endtask

  // the same with one counter read first, so that it is read as close as can be to now
  task counters_from(int comm, cnt_idx_e lead, output int unsigned values[8]);
    errors.count(0, comm, lead, values[int'(lead)]);
    for (int i = 0; i < 8; i++)
      if (i != int'(lead)) errors.count(0, comm, cnt_idx_e'(i), values[i]);
  endtask

  static function string cnt_name(int index);
    cnt_idx_e counter = cnt_idx_e'(index);
    return counter.name();
  endfunction

  task read_blocks(int e, output int blocks);
    bit [31:0] value;
    env.sw[e].reg_read(tb_tests_errors::REG_FREE_COUNT, value);
    blocks = int'(value[22:16]);
  endtask

  function string counter_string(int unsigned values[8]);
    return $sformatf(
        "STALE_DROP %0d DUPLICATE %0d RETRY_SENT %0d RETRY_RCVD %0d POOL_ADMIT %0d COMPLETION %0d ABORT %0d SEQ_DROP %0d",
        values[0],
        values[1],
        values[2],
        values[3],
        values[4],
        values[5],
        values[6],
        values[7]
    );
  endfunction

  // The communicator's eight counters against the expected values; -1 takes any value.
  function void check_counters(int unsigned seen[8], int want[8], string when);
    foreach (want[i]) begin
      if (want[i] >= 0 && seen[i] != want[i]) begin
        tb_report::fail($sformatf(
                        "counter %s reads %0d %s, expected %0d (%s)",
                        cnt_name(
                            i
                        ),
                        seen[i],
                        when,
                        want[i],
                        counter_string(
                            seen
                        )
                        ));
      end
    end
  endfunction

  function tb_packet made_packet(int comm, int gen, int seq, int step, int chunk, int bytes,
                                 dtype_e dtype = DT_FP32, redop_e op = OP_SUM);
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
    hdr.payload_bytes = 32'(bytes);
    pkt.src = PARTNER;
    pkt.set_header(hdr);
    for (int offset = 0; offset < bytes; offset += LINE_BYTES)
    pkt.add_payload({32{32'h5EED_0000 | 32'(offset)}},
                    (bytes - offset) < LINE_BYTES ? bytes - offset : LINE_BYTES);
    return pkt;
  endfunction

  function void mark_resend(tb_packet pkt);
    pkt.hdr.flags[HDR_FLAG_RESEND] = 1'b1;
    pkt.data[0][HDR_W-1:0] = pkt.hdr;
  endfunction

  // Engine e's retries for a packet in the TX log from index first on. Each must carry the
  // packet's header as a retry with the given rank (-1 for any), and rank is set to the last
  // one's.
  function int retries_for(int e, int first, tb_packet pkt, int want_rank, output int rank);
    int found = 0;
    rank = -1;
    for (int i = first; i < env.transport.tx_log.size(); i++) begin
      tb_packet seen = env.transport.tx_log[i];
      erm_hdr_t want = pkt.hdr;
      if (seen.src != e || seen.hdr.pkt_type != PKT_RETRY) continue;
      if (seen.hdr.comm != pkt.hdr.comm || seen.hdr.gen != pkt.hdr.gen ||
          seen.hdr.seq != pkt.hdr.seq || seen.hdr.step != pkt.hdr.step ||
          seen.hdr.chunk != pkt.hdr.chunk)
        continue;
      found++;
      rank = int'(seen.hdr.src_rank);
      want.pkt_type = PKT_RETRY;
      want.flags = '0;
      want.payload_bytes = '0;
      want.src_rank = want_rank < 0 ? seen.hdr.src_rank : rank_t'(want_rank);
      if (seen.hdr != want || seen.dst != pkt.src)
        tb_report::fail($sformatf(
                        "retry %s towards endpoint %0d, expected %s towards %0d",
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

  // Every packet of the list got exactly count retries with the given rank.
  function void check_retries(tb_packet list[$], int first, int count, int want_rank, string what);
    foreach (list[i]) begin
      int rank;
      int found = retries_for(0, first, list[i], want_rank, rank);
      if (found != count)
        tb_report::fail(
            $sformatf(
            "%s: %0d retries for %s, expected %0d", what, found, hdr_string(list[i].hdr), count));
    end
  endfunction

  // recreate_gen_edges

  // Communicator 470 at rank 1 of two, with a silent partner, is created with generation g
  // and has a 4 KiB allreduce live, which posts only chunk 0 of its four. The partner's data
  // of chunks 2 and 3 is refused (quota 0) or stored (quota 2), and the communicator is
  // destroyed. It is created again with quota 3 and generation g - 127, g - 128 or g + 1,
  // and the partner's packets of chunks 0 to 3 come again as resends of generation g. For g - 127 they are ahead: three are stored, and the fourth and a
  // packet of the active generation are refused, because the quota counts the entries of
  // every generation. The next destroy frees the three, or OK commits keep them as long as g
  // is not behind the new generation and free them as STALE_DROP once it is. For g - 128
  // and g + 1, g is behind, so every resend is dropped as STALE_DROP with no retry. The
  // generations are picked so that g, the new generation or the commits wrap past 255.
  task gen_edges();
    int gens[6] = '{0, 127, 128, 255, 1, 254};
    tb_comm_cfg cc;
    errors.start(1, 6, 8);
    env.sb.allow_unknown_packets = 1'b1;
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    ports.set_quiet(DRAIN_SHORT);
    cc = errors.peer_comm(470, 2, 1);
    cc.chunk_code = 0;
    cc.window = 2;
    foreach (gens[g]) begin
      for (int variant = AHEAD_DESTROY; variant <= BEHIND_1; variant++) begin
        string label = $sformatf("g %0d, %s", gens[g], variant_name(variant));
        bit ok;
        first_incarnation(cc, gens[g], (g + variant) % 2 == 0, label, ok);
        if (ok) second_incarnation(cc, gens[g], variant, (g + variant) % 4 < 2, label);
        if (tb_report::errors != 0) return;
        $display("EDGES %s done at cycle %0d", label, tb_cycle);
      end
    end
    errors.finish_all(20000);
  endtask

  static function string variant_name(int variant);
    case (variant)
      AHEAD_DESTROY: return "g - 127 destroyed";
      AHEAD_COMMIT: return "g - 127 committed";
      BEHIND_128: return "g - 128";
      default: return "g + 1";
    endcase
  endfunction

  // Created with generation gen, an allreduce live, the partner's data of its chunks 2 and
  // 3 refused or stored, then destroyed. With W = 2 a chunk of recursive doubling is in
  // flight alone, and chunk 0 waits for the partner, so chunks 2 and 3 are never posted.
  task first_incarnation(tb_comm_cfg cc, int gen, bit refuse, string label, output bit ok);
    tb_raw_coll raw;
    erm_cmd_t   cmds[$];
    tb_expect   list[$];
    tb_packet   sent[$];
    int unsigned kept[8], after[8];
    int blocks;
    int first_log = env.transport.tx_log.size();
    cc.gen   = gen;
    cc.quota = refuse ? 0 : 2;
    ports.create_within(cc, {label, ", first creation"}, ok);
    if (!ok) return;
    raw = errors.prepare_raw(cc, 4096);
    cmds.push_back(raw.cmd);
    errors.post_batch(0, cc.ring, cmds, list);
    raw.ex = list[0];
    raw.ex.allowed = '{ST_ABORT_DESTROY};
    errors.wait_live(0, 1, 5000);

    for (int chunk = 2; chunk <= 3; chunk++) begin
      tb_packet pkt = made_packet(cc.comm, gen, raw.ex.seq, 1, chunk, 1024);
      sent.push_back(pkt);
      env.transport.inject(pkt, 0, chunk);
    end
    errors.wait_taken(sent, 5000);
    if (refuse) begin
      errors.wait_counter(0, cc.comm, CNT_RETRY_SENT, 2, {label, ", first incarnation, quota 0"});
      check_retries(sent, first_log, 1, 1, {label, ", first incarnation"});
    end else begin
      errors.wait_counter(0, cc.comm, CNT_POOL_ADMIT, 2, {label, ", first incarnation, quota 2"});
      read_blocks(0, blocks);
      if (blocks != BLOCKS - 2)
        tb_report::fail($sformatf(
                        "%s: %0d pool blocks free with two packets stored, expected %0d",
                        label,
                        blocks,
                        BLOCKS - 2
                        ));
      check_retries(sent, first_log, 0, -1, {label, ", first incarnation"});
    end

    counters(0, cc.comm, kept);
    ports.destroy_all_free(cc.comm, {label, ", first destroy"});
    env.wait_expects(list, 5000);
    counters(0, cc.comm, after);

    // ABORT may count the allreduce that the destroy ended
    foreach (kept[i]) begin
      if (after[i] != kept[i] && !(i == int'(CNT_ABORT) && after[i] == kept[i] + 1))
        tb_report::fail($sformatf(
                        "%s: counter %s went from %0d to %0d at the destroy",
                        label,
                        cnt_name(
                            i
                        ),
                        kept[i],
                        after[i]
                        ));
    end
  endtask

  // Created again after first_incarnation with quota 3, and the partner's packets of the
  // destroyed generation gen resent. AHEAD_COMMIT commits to gen itself when to_gen is set,
  // and to gen - 64 otherwise, before the commit to gen + 1.
  task second_incarnation(tb_comm_cfg cc, int gen, int variant, bit to_gen, string label);
    tb_packet resends[$];
    tb_packet refused[$];
    tb_packet stored[$];
    tb_packet all[$];
    int unsigned values[8], full_before, full_after, invalid_before, invalid_after;
    int want[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int blocks;
    int first_log;
    bit ahead = variant == AHEAD_DESTROY || variant == AHEAD_COMMIT;
    int active = variant == BEHIND_128 ? gen - 128 : (variant == BEHIND_1 ? gen + 1 : gen - 127);
    bit ok;
    cc.gen   = active & 8'hFF;
    cc.quota = 3;
    ports.create_within(cc, {label, ", second creation"}, ok);
    if (!ok) return;
    counters(0, cc.comm, values);
    check_counters(values, want, {label, " after the second creation"});
    errors.count(0, 0, CNT_POOL_FULL, full_before);
    errors.count(0, 0, CNT_INVALID_COMM, invalid_before);
    first_log = env.transport.tx_log.size();

    // the destroyed allreduce's four chunks again, then one packet of the active generation
    for (int chunk = 0; chunk < 4; chunk++) begin
      tb_packet pkt = made_packet(cc.comm, gen, 0, 1, chunk, 1024);
      mark_resend(pkt);
      resends.push_back(pkt);
      all.push_back(pkt);
      if (ahead && chunk < 3) stored.push_back(pkt);
      else if (ahead) refused.push_back(pkt);
    end
    if (ahead) begin
      tb_packet pkt = made_packet(cc.comm, cc.gen, 5, 1, 0, 1024);
      refused.push_back(pkt);
      all.push_back(pkt);
    end
    foreach (all[i]) env.transport.inject(all[i], 0, 1 + i);
    errors.wait_taken(all, 5000);
    idle(200);

    counters(0, cc.comm, values);
    errors.count(0, 0, CNT_POOL_FULL, full_after);
    errors.count(0, 0, CNT_INVALID_COMM, invalid_after);
    read_blocks(0, blocks);
    if (ahead) begin
      want[int'(CNT_POOL_ADMIT)] = 3;
      want[int'(CNT_RETRY_SENT)] = 2;
      check_counters(values, want, {label, " with three resends stored"});
      check_retries(stored, first_log, 0, -1, {label, ", stored resends"});
      check_retries(refused, first_log, 1, 1, {label, ", beyond the quota"});
      if (full_after - full_before != 2)
        tb_report::fail($sformatf(
                        "%s: POOL_FULL rose by %0d, expected 2", label, full_after - full_before));
      if (blocks != BLOCKS - 3)
        tb_report::fail($sformatf(
                        "%s: %0d pool blocks free with three resends stored, expected %0d",
                        label,
                        blocks,
                        BLOCKS - 3
                        ));
    end else begin
      want[int'(CNT_STALE_DROP)] = 4;
      check_counters(values, want, {label, " with the resends of a generation behind"});
      check_retries(resends, first_log, 0, -1, {label, ", stale resends"});
      if (full_after != full_before || blocks != BLOCKS)
        tb_report::fail($sformatf(
                        "%s: POOL_FULL rose by %0d and %0d pool blocks are free, expected 0 and %0d",
                        label,
                        full_after - full_before,
                        blocks,
                        BLOCKS
                        ));
    end
    if (invalid_after != invalid_before)
      tb_report::fail($sformatf(
                      "%s: INVALID_COMM rose by %0d", label, invalid_after - invalid_before));
    if (tb_report::errors != 0) return;

    if (variant == AHEAD_COMMIT) commit_past(cc, gen, to_gen, label);
    ports.destroy_all_free(cc.comm, {label, ", second destroy"});
    ports.check_engine(PAGES, BLOCKS, {label, " after the second destroy"});
  endtask

  // Generation gen is stored ahead of the active one. An OK commit to gen or gen - 64 keeps
  // its three entries, and the commit to gen + 1 frees them as STALE_DROP. That commit is 128
  // ahead of the generation created, which is still draining, so its completion cannot be
  // written sooner than DRAIN_QUIET cycles after the first commit's doorbell.
  task commit_past(tb_comm_cfg cc, int gen, bit to_gen, string label);
    tb_expect commits[$];
    tb_expect passing;
    int unsigned stale;
    int blocks;
    longint unsigned rung, written;
    int keep_gen = to_gen ? gen : gen - 64;
    cc.gen = keep_gen & 8'hFF;
    errors.commit_peer(cc, commits);
    rung = env.axil[0].accepted_at;
    env.wait_expects(commits, 20000);
    if (!commits[0].done) return;
    idle(100);
    errors.count(0, cc.comm, CNT_STALE_DROP, stale);
    read_blocks(0, blocks);
    if (stale != 0 || blocks != BLOCKS - 3)
      tb_report::fail($sformatf(
                      "%s: STALE_DROP %0d and %0d pool blocks free after the commit to %0d, expected 0 and %0d",
                      label,
                      stale,
                      blocks,
                      cc.gen,
                      BLOCKS - 3
                      ));

    cc.gen = (gen + 1) & 8'hFF;
    errors.commit_peer(cc, commits);
    passing = commits[0];
    if (passing.allowed[0] != ST_OK)
      tb_report::fail({"testbench: the model refuses the commit past the stored generation, ", label
                      });
    env.wait_expects(commits, 20000 + DRAIN_SHORT);
    if (!passing.done) return;
    written = env.mem[0].cpl_write_cycle.exists(passing.tag) ?
        env.mem[0].cpl_write_cycle[passing.tag] : passing.done_cycle;
    $display("EDGES %s: commit to %0d written %0d cycles after the doorbell of the commit to %0d",
             label, cc.gen, written - rung, keep_gen & 8'hFF);
    if (written - rung < DRAIN_SHORT)
      tb_report::fail($sformatf(
                      "%s: the commit to %0d completed %0d cycles after the commit to %0d, before the drain of DRAIN_QUIET %0d cycles",
                      label,
                      cc.gen,
                      written - rung,
                      keep_gen & 8'hFF,
                      DRAIN_SHORT
                      ));
    errors.wait_counter(0, cc.comm, CNT_STALE_DROP, 3, {label, ", after the commit past g"});
    read_blocks(0, blocks);
    if (blocks != BLOCKS)
      tb_report::fail(
          $sformatf(
          "%s: %0d pool blocks free after the commit past g, expected %0d", label, blocks, BLOCKS));
  endtask

  // destroy_counters_sweep, destroy_counters_live

  // Communicator 480 at rank 1 of two, quota 0, finishes one barrier, so its next sequence
  // number is 1. Then a train of header-only packets, or of 1 KiB packets in the last three
  // trials, arrives with headers from about 30 cycles before the DESTROY write to 30 cycles
  // after it. While the communicator is valid, a packet of a later sequence number is
  // refused with a retry of rank 1 (RETRY_SENT), one of sequence 0 is answered with an abort
  // packet (SEQ_DROP), and one of the generation before is dropped (STALE_DROP). Once it is
  // invalid, each counts INVALID_COMM and gets a retry of rank 0. So every reply tells on
  // which side of the destroy the engine put its packet.
  //
  // We take the response of the DESTROY write as the instant of the destroy, because the
  // specification's register port lets a write take effect no later than its response. The
  // counters of the communicator are read right after that response and again 2,000 cycles
  // later, and they must be equal: a destroyed communicator keeps its counters until it is
  // created again, and a packet for an invalid communicator counts only INVALID_COMM. A
  // packet whose header came after the response must be on the invalid side.
  //
  // destroy_counters_live runs communicator 481 the same way with an allreduce live at the
  // destroy, so its ABORT_DESTROY completion and abort packet come after the instant too. The
  // specification counts that entry in ABORT as it is written, up to the destroy's finish, so
  // ABORT may rise by one when the entry is written after the response and by nothing else.
  // The first read takes ABORT, and RETRY_SENT in the other test, ahead of the rest.
  task counters_sweep(bit live);
    tb_comm_cfg cc;
    errors.start(1, 6, 8);
    env.sb.allow_unknown_packets = 1'b1;
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    cc = errors.peer_comm(live ? 481 : 480, 2, 1);
    cc.chunk_code = 0;
    cc.window = 2;
    cc.quota = 0;
    valid_total = 0;
    invalid_total = 0;
    abort_moves.delete();
    for (int trial = 0; trial < SWEEP_TRIALS; trial++) begin
      sweep_trial(cc, trial, live);
      if (tb_report::errors != 0) return;
    end
    $display("SWEEP %0d packets on the valid side and %0d on the invalid side", valid_total,
             invalid_total);
    if (valid_total == 0 || invalid_total == 0)
      tb_report::fail($sformatf(
                      "the sweep missed the destroy: %0d packets valid and %0d invalid",
                      valid_total,
                      invalid_total
                      ));
    errors.finish_all(20000);
    if (live)
      $display(
          "SWEEP ABORT counted after the DESTROY response, at the aborted entry, in %0d of %0d trials",
          abort_moves.size(),
          SWEEP_TRIALS
      );
  endtask

  task sweep_trial(tb_comm_cfg cc, int trial, bit live);
    string label = $sformatf("trial %0d", trial);
    tb_coll barrier;
    tb_packet partner[$];
    tb_raw_coll raw;
    tb_expect list[$];
    tb_packet train[$];
    int kinds[$];
    int unsigned first[8], later[8], values[8];
    int unsigned invalid_before, invalid_after, full_before, full_after;
    int want[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int valid_count[3] = '{0, 0, 0};
    int invalid_count = 0;
    int aborts = 0;
    int first_log;
    int spacing = trial < 6 ? 2 : 10;
    int phase = trial < 6 ? trial % 2 : 3 * (trial - 6);
    int bytes = trial < 6 ? 0 : 1024;
    int count = 0;
    int lead;
    int next_seq;
    longint unsigned start, base, accepted, responded, last_valid, first_invalid;
    string outcomes = "";
    bit ok;

    // created again, counters zeroed, one barrier done
    cc.gen = (17 * trial + 3) & 8'hFF;
    ports.create_within(cc, {label, ", creation"}, ok);
    if (!ok) return;
    counters(0, cc.comm, values);
    check_counters(values, want, {label, " after the creation"});
    first_log = env.transport.tx_log.size();
    barrier   = env.prepare_coll(cc, OPC_BARRIER, DT_FP32, OP_SUM, 0);
    env.post_member(cc, barrier, 0);

    // with quota 0 the partner's packet must wait for our post, which our own packet shows
    start = tb_cycle;
    forever begin
      if (sent_since(first_log, PKT_DATA)) break;
      if (tb_cycle - start > 20000) begin
        tb_report::fail({label, ": the barrier sent nothing"});
        return;
      end
      @(posedge env.ctl.clk);
    end
    partner.push_back(made_packet(cc.comm, cc.gen, 0, 1, 0, 0, DT_FP64, OP_SUM));
    env.transport.inject(partner[0], 0, 1);
    env.wait_expects('{barrier.expects[cc.peer_rank]}, 20000);
    next_seq = 1;
    if (live) begin
      erm_cmd_t cmds[$];
      raw = errors.prepare_raw(cc, 1024);
      cmds.push_back(raw.cmd);
      errors.post_batch(0, cc.ring, cmds, list);
      raw.ex = list[0];
      raw.ex.allowed = '{ST_ABORT_DESTROY};
      errors.wait_live(0, 1, 5000);
      next_seq = 2;
    end
    errors.count(0, 0, CNT_INVALID_COMM, invalid_before);
    errors.count(0, 0, CNT_POOL_FULL, full_before);

    // No register access may come between the lead's measure and the destroy, so the
    // completion poller stays off until the counters have been read.
    env.sw[0].cq_paused[cc.cq] = 1'b1;
    while (env.axil[0].busy) @(posedge env.ctl.clk);
    start = tb_cycle;
    env.sw[0].reg_write(REG_COMM_ID, 32'(cc.comm));
    lead = int'(env.axil[0].accepted_at - start);
    first_log = env.transport.tx_log.size();

    // the train, ready from base on, and the destroy accepted near base + 30
    base = tb_cycle + 100;
    for (int offset = phase; offset <= 60; offset += spacing) begin
      int kind = (count + trial) % 3;
      tb_packet pkt;
      case (kind)
        KIND_REFUSED: pkt = made_packet(cc.comm, cc.gen, next_seq + count, 1, count, bytes);
        KIND_FINISHED: pkt = made_packet(cc.comm, cc.gen, 0, 1, count, bytes);
        default: pkt = made_packet(cc.comm, cc.gen - 1, count, 1, count, bytes);
      endcase
      env.transport.inject(pkt, 0, int'(base + longint'(offset) - tb_cycle));
      train.push_back(pkt);
      kinds.push_back(kind);
      count++;
    end
    while (tb_cycle + longint'(lead) < base + 30) @(posedge env.ctl.clk);
    env.sw[0].reg_write(REG_COMM_CMD, 32'(COMM_CMD_DESTROY));
    responded = tb_cycle;
    ports.destroyed = 1'b1;
    accepted = env.axil[0].accepted_at;
    counters_from(cc.comm, live ? CNT_ABORT : CNT_RETRY_SENT, first);
    erm_dpi_destroy(env.sw[0].model, cc.comm);
    env.sw[0].cq_paused[cc.cq] = 1'b0;
    while (tb_cycle < responded + SETTLE) @(posedge env.ctl.clk);
    counters(0, cc.comm, later);
    errors.wait_taken(train, 5000);
    errors.count(0, 0, CNT_INVALID_COMM, invalid_after);
    errors.count(0, 0, CNT_POOL_FULL, full_after);
    if (live) begin
      env.wait_expects(list, 5000);
      if (raw.ex.done && env.mem[0].cpl_write_cycle.exists(raw.ex.tag))
        $display(
            "SWEEP %s: ABORT_DESTROY completion written %0d cycles after the DESTROY response",
            label,
            env.mem[0].cpl_write_cycle[raw.ex.tag] - responded
        );
    end

    $display(
        "SWEEP %s: DESTROY accepted at %0d, response %0d cycles later, counters read from %0d to %0d",
        label, accepted, responded - accepted, responded, tb_cycle);
    $display("SWEEP %s: right after the response %s", label, counter_string(first));
    $display("SWEEP %s: 2,000 cycles later     %s", label, counter_string(later));
    foreach (first[i]) begin
      if (later[i] == first[i]) continue;

      // The aborted allreduce's entry counts ABORT when it is written, which the specification
      // allows up to the destroy's finish, so one step is expected if it came after the read.
      if (live && i == int'(CNT_ABORT) && later[i] == first[i] + 1 && raw.ex.done &&
          env.mem[0].cpl_write_cycle.exists(
              raw.ex.tag
          ) && env.mem[0].cpl_write_cycle[raw.ex.tag] > responded) begin
        abort_moves.push_back(label);
        continue;
      end
      tb_report::fail($sformatf(
                      "%s: counter %s of the destroyed communicator went from %0d right after the DESTROY response to %0d %0d cycles later",
                      label,
                      cnt_name(
                          i
                      ),
                      first[i],
                      later[i],
                      SETTLE
                      ));
    end

    // which side of the destroy each packet was put on, from its reply
    last_valid = 0;
    first_invalid = 0;
    foreach (train[i]) begin
      int rank;
      int found = retries_for(0, first_log, train[i], -1, rank);
      bit valid = kinds[i] == KIND_REFUSED ? rank == 1 : found == 0;
      longint signed offset = longint'(train[i].header_cycle) - longint'(accepted);
      if (kinds[i] == KIND_REFUSED ? found != 1 : found > 1)
        tb_report::fail($sformatf("%s: %0d retries for %s", label, found, hdr_string(train[i].hdr)
                        ));
      if (found != 0 && rank != (valid ? 1 : 0))
        tb_report::fail($sformatf(
                        "%s: retry of rank %0d for %s", label, rank, hdr_string(train[i].hdr)));
      if (valid) begin
        valid_count[kinds[i]]++;
        if (train[i].header_cycle > last_valid) last_valid = train[i].header_cycle;
      end else begin
        invalid_count++;
        if (first_invalid == 0 || train[i].header_cycle < first_invalid)
          first_invalid = train[i].header_cycle;
      end
      if (valid && train[i].header_cycle > responded)
        tb_report::fail($sformatf(
                        "%s: %s arrived %0d cycles after the DESTROY response and was taken for the valid communicator",
                        label,
                        hdr_string(
                            train[i].hdr
                        ),
                        train[i].header_cycle - responded
                        ));
      outcomes = {
        outcomes,
        $sformatf(
            " %0d%s%s",
            offset,
            kinds[i] == KIND_REFUSED ? "R" : (kinds[i] == KIND_FINISHED ? "S" : "T"),
            valid ? "v" : "i"
        )
      };
    end
    $display("SWEEP %s: header cycle from the DESTROY handshake, kind and side:%s", label,
             outcomes);
    if (first_invalid != 0 && last_valid > first_invalid)
      tb_report::fail($sformatf(
                      "%s: a packet %0d cycles after the first invalid one was taken for the valid communicator",
                      label,
                      last_valid - first_invalid
                      ));

    // abort packets answering the finished sequence number
    for (int i = first_log; i < env.transport.tx_log.size(); i++) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src != 0 || pkt.hdr.pkt_type != PKT_ABORT || int'(pkt.hdr.comm) != cc.comm ||
          int'(pkt.hdr.gen) != cc.gen || pkt.hdr.seq != 0)
        continue;
      aborts++;
      if (pkt.hdr.reason != 8'(ST_PEER_ABORT) || pkt.hdr.src_rank != 0 || pkt.dst != PARTNER)
        tb_report::fail($sformatf(
                        "%s: abort %s towards %0d, expected reason %0d, rank 0, towards %0d",
                        label,
                        hdr_string(
                            pkt.hdr
                        ),
                        pkt.dst,
                        ST_PEER_ABORT,
                        PARTNER
                        ));
    end
    if (aborts != valid_count[KIND_FINISHED])
      tb_report::fail($sformatf(
                      "%s: %0d abort packets for %0d packets of the finished sequence number",
                      label,
                      aborts,
                      valid_count[KIND_FINISHED]
                      ));

    // each packet counted once, on its own side
    want[int'(CNT_STALE_DROP)] = valid_count[KIND_STALE];
    want[int'(CNT_RETRY_SENT)] = valid_count[KIND_REFUSED];
    want[int'(CNT_COMPLETION)] = 1;
    want[int'(CNT_ABORT)] = live ? -1 : 0;
    want[int'(CNT_SEQ_DROP)] = valid_count[KIND_FINISHED];
    check_counters(later, want, $sformatf("%0d cycles after the destroy, %s", SETTLE, label));
    if (full_after - full_before != valid_count[KIND_REFUSED])
      tb_report::fail($sformatf(
                      "%s: POOL_FULL rose by %0d for %0d refused packets",
                      label,
                      full_after - full_before,
                      valid_count[KIND_REFUSED]
                      ));
    if (invalid_after - invalid_before != invalid_count)
      tb_report::fail($sformatf(
                      "%s: INVALID_COMM rose by %0d for %0d packets after the destroy",
                      label,
                      invalid_after - invalid_before,
                      invalid_count
                      ));
    valid_total += train.size() - invalid_count;
    invalid_total += invalid_count;
    ports.check_engine(PAGES, BLOCKS, {label, " after the destroy"});
  endtask

  // engine 0 sent a packet of the type since TX log index first
  function bit sent_since(int first, pkt_type_e kind);
    for (int i = first; i < env.transport.tx_log.size(); i++) begin
      if (env.transport.tx_log[i].src == 0 && env.transport.tx_log[i].hdr.pkt_type == kind)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // recreate_late_packet

  // Communicator 199 at rank 0 of two is created with generation 131, with transport latency
  // 250 and DRAIN_QUIET 1,000, and a 1 KiB allreduce (seq 0) is admitted while the partner
  // has not sent yet. At T the communicator is destroyed, so the allreduce completes with
  // ABORT_DESTROY and its abort packet leaves at about T + 12. A SHADOW write and a COMMIT
  // that creates the communicator again with 131 follow at once, then the next allreduce,
  // seq 0 of the new incarnation, with the old one's key. The partner sent its data of the
  // old allreduce at T + 116, before our abort packet reached it at about T + 262, so the
  // data arrives at about T + 375, and the partner's own abort packet about 250 cycles later.
  //
  // The creation waits until DRAIN_QUIET after the later of the commit's arrival at the ring
  // head and the end of the old allreduce. Software should post it only once the partner's
  // destroy has finished, but the engine's wait alone covers these packets. Both find the
  // communicator invalid and count INVALID_COMM, and the data gets a retry of rank 0. Then
  // the peer model plays the partner's new allreduce, and ours must write the new sum with
  // only COMPLETION counted. Created at once, the communicator would combine the old data
  // into the new allreduce.
  task late_packet();
    tb_tests_recreate_drain drain = new(env);
    tb_comm_cfg cc;
    tb_raw_coll raw;
    tb_peer partner;
    tb_packet data, notice, own_abort;
    tb_expect creating;
    tb_coll coll;
    int want[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int unsigned invalid;
    longint unsigned accepted, answered, rung, end_low, end_high;
    int first;
    int found;
    drain.start();
    cc = drain.make_comm(199, LATE_GEN);
    drain.commit_now(cc, "first creation");
    if (tb_report::errors != 0) return;
    partner = drain.old_partner(cc, cc.gen, 0);
    drain.old_allreduce(cc, "old allreduce", raw);
    if (tb_report::errors != 0) return;
    errors.count(0, 0, CNT_INVALID_COMM, invalid);
    first = env.transport.tx_log.size();

    // the destroy, the creation with the same generation and the new allreduce behind it
    drain.destroy(cc.comm, accepted, answered);
    data = drain.old_data(partner, 1'b0);
    drain.send_at(data, accepted + PARTNER_SENDS + cfg.transport_latency + data.data.size());
    drain.commit(cc, "creation with the same generation", creating, rung);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 1024);
    env.post_member(cc, coll, 0);
    if (coll.gen != raw.ex.gen || coll.seq != raw.ex.seq)
      tb_report::fail("testbench: the new allreduce does not have the old one's key");

    // the partner's abort packet answers ours
    drain.old_end(cc, raw, first, "old allreduce", end_low, end_high, own_abort);
    if (own_abort == null) return;
    notice = drain.control_packet(cc, PKT_ABORT, cc.gen, 0, ST_PEER_ABORT);
    drain.send_at(notice, own_abort.last_tx_cycle + 2 * cfg.transport_latency + 4);

    // the creation waits for the drain, and the peer model then plays the new allreduce
    env.wait_expects('{creating}, tb_tests_recreate_drain::QUIET + 5000);
    if (creating.done) env.peer.setup(coll.model, cc.peer_rank, 0);
    errors.wait_taken('{data, notice}, 5000);
    $display(
        "LATE our abort packet left at T + %0d, the partner's data and abort headers at T + %0d and T + %0d",
        own_abort.last_tx_cycle - accepted, data.header_cycle - accepted,
        notice.header_cycle - accepted);
    drain.check_commit(creating, rung, 1'b1, end_low, drain.later(answered, end_high), accepted,
                       "creation with the same generation");
    if (!creating.done) return;
    drain.finish_new(coll, "new allreduce");
    idle(100);
    found = drain.retries_since(first, data, "old data");
    if (found != 1) tb_report::fail($sformatf("%0d retries for the old data, expected 1", found));
    drain.check_invalid(invalid, 2, "old data and the partner's abort packet");
    want[int'(CNT_COMPLETION)] = 1;
    drain.check_counters(cc.comm, want, "after the new allreduce");
    drain.check_blocks(BLOCKS, "after the new allreduce");
    errors.finish_all(20000);
  endtask
endclass
