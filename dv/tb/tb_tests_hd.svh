// Directed tests of halving-doubling inside each whole chunk
class tb_tests_hd;
  tb_env env;
  tb_cfg cfg;
  tb_tests_review review;
  tb_tests_early early;

  localparam int unsigned SKEW = 1100;
  localparam int unsigned NEVER = 32'hFFFF_FFFF;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    review = new(env);
    early = new(env);
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "hd_chunk_p2_p8",
        "hd_chunk_peer_p9_p12",
        "hd_chunk_peer_p13_p17",
        "hd_chunk_in_place",
        "hd_chunk_fp8",
        "hd_chunk_p128",
        "hd_chunk_1k_p8",
        "hd_chunk_trailing_doubling",
        "hd_chunk_threshold",
        "hd_chunk_retry_every_step",
        "hd_early_retry_late_load",
        "hd_postfold_p3_p17",
        "hd_trailing_reservation",
        "hd_destroy_mixed_steps",
        "hd_watchdog_mixed_steps"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_hd tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "hd_chunk_p2_p8": engines_sweep();
      "hd_chunk_peer_p9_p12": peer_sweep(9, 12);
      "hd_chunk_peer_p13_p17": peer_sweep(13, 17);
      "hd_chunk_in_place": in_place();
      "hd_chunk_fp8": fp8();
      "hd_chunk_p128": p128();
      "hd_chunk_1k_p8": one_kib_p8();
      "hd_chunk_trailing_doubling": trailing_doubling();
      "hd_chunk_threshold": threshold();
      "hd_chunk_retry_every_step": retry_every_step();
      "hd_early_retry_late_load": early_retry_late_load();
      "hd_postfold_p3_p17": postfold();
      "hd_trailing_reservation": trailing_reservation();
      "hd_destroy_mixed_steps": mixed_steps(1'b1);
      "hd_watchdog_mixed_steps": mixed_steps(1'b0);
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  // common steps

  task start();
    review.start();
    for (int e = 0; e < env.n; e++) env.mem[e].log_reads = 1'b1;
  endtask

  static function int log2_of(int value);
    int bits = 0;
    while ((2 << bits) <= value) bits++;
    return bits;
  endfunction

  function tb_comm_cfg hd_comm(int comm, int nranks, int chunk_code, int window, int first = 0);
    tb_comm_cfg cc = env.make_comm(comm, nranks, first);
    cc.chunk_code = chunk_code;
    cc.window = window;
    cc.hd_threshold = 0;
    return cc;
  endfunction

  // The smallest chunk code whose chunks split into p' blocks of whole lines.
  static function int chunk_code_for(int nranks);
    int pow2 = tb_cov::pow2_floor(nranks);
    int code = 0;
    while ((1024 << code) < 128 * pow2 && code < 4) code++;
    return code;
  endfunction

  // Chunk j runs halving-doubling exactly when the rules of Algorithms, Halving-doubling hold.
  static function bit chunk_runs_hd(tb_comm_cfg cc, int length, int chunk);
    int pow2 = tb_cov::pow2_floor(cc.nranks);
    longint chunk_bytes = longint'(1024) << cc.chunk_code;
    return longint'(length) > longint'(cc.hd_threshold) && pow2 >= 2 &&
        chunk_bytes >= 128 * pow2 && (longint'(chunk) + 1) * chunk_bytes <= longint'(length);
  endfunction

  // Every first send of an FP32 collective has a step and a payload that the algorithm allows
  // for its chunk. Halving step k carries C >> (k + 1) bytes, allgather step k carries
  // C >> (log2(p') - k), and a chunk that does not run halving-doubling sends its whole length
  // at every step.
  function void check_shape(tb_comm_cfg cc, tb_coll coll, output int hd_packets,
                            output int doubling_packets);
    int pow2 = tb_cov::pow2_floor(cc.nranks);
    int levels = log2_of(pow2);
    int chunk_bytes = 1024 << cc.chunk_code;
    hd_packets = 0;
    doubling_packets = 0;
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      int step;
      int chunk;
      int bytes;
      int expected;
      string text;
      if (pkt.hdr.pkt_type != PKT_DATA || !tb_tests_review::same_coll(pkt.hdr, coll)) continue;
      step = int'(pkt.hdr.step);
      chunk = int'(pkt.hdr.chunk);
      bytes = int'(pkt.hdr.payload_bytes);
      text = hdr_string(pkt.hdr);
      expected = -1;
      if (chunk_runs_hd(cc, coll.length, chunk)) begin
        hd_packets++;
        if (step == STEP_FOLD || step == STEP_POSTFOLD) expected = chunk_bytes;
        else if (step >= 1 && step <= levels) expected = chunk_bytes >> step;
        else if (step >= 33 && step < 33 + levels) expected = chunk_bytes >> (levels - (step - 33));
      end else begin
        int left = coll.length - chunk * chunk_bytes;
        doubling_packets++;
        if (step == STEP_FOLD || step == STEP_POSTFOLD || (step >= 1 && step <= levels))
          expected = left < chunk_bytes ? left : chunk_bytes;
      end
      if (expected < 0)
        tb_report::fail($sformatf("engine %0d sent a step outside the algorithm: %s", pkt.src, text
                        ));
      else if (bytes != expected)
        tb_report::fail($sformatf(
                        "engine %0d: %0d payload bytes, expected %0d: %s", pkt.src, bytes, expected,
                        text));
    end
  endfunction

  // one collective on engines, every rank checked for resends, retry order and release
  task engines_coll(tb_comm_cfg cc, int length, int unsigned limit = 100000,
                    bit in_place = 1'b0, int src_offset = 0, int dst_offset = 0);
    tb_coll coll;
    int hd_packets;
    int doubling_packets;
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length, 1'b0, src_offset, dst_offset,
                   in_place, 0, coll);
    env.wait_expects(coll.expects, limit);
    check_shape(cc, coll, hd_packets, doubling_packets);
    if (hd_packets == 0)
      tb_report::fail($sformatf("comm %0d p=%0d: no chunk ran halving-doubling", cc.comm,
                                cc.nranks));
    for (int rank = 0; rank < cc.nranks; rank++) begin
      review.check_resends(coll, rank);
      review.check_stamp(coll, rank);
      review.check_release(coll, rank);
    end
    erm_dpi_coll_free(coll.model);
    coll.model = null;
  endtask

  // one collective of engine 0 against the peer model
  task peer_coll(tb_comm_cfg cc, int length, int unsigned limit = 100000);
    tb_coll coll;
    int hd_packets;
    int doubling_packets;
    early.peer_defaults();
    early.peer_start(cc, length, coll);
    env.post_member(cc, coll, 0);
    early.peer_finish(cc, coll, limit);
    check_shape(cc, coll, hd_packets, doubling_packets);
    if (hd_packets == 0)
      tb_report::fail($sformatf("comm %0d p=%0d rank %0d: no chunk ran halving-doubling", cc.comm,
                                cc.nranks, cc.peer_rank));
    env.peer.model = null;
    erm_dpi_coll_free(coll.model);
    coll.model = null;
  endtask

  // p = 2 to 8 on engines

  // Three whole chunks and a trailing chunk of 700 bytes on every size, all in flight at once.
  task engines_sweep();
    tb_comm_cfg comms[$];
    tb_coll colls[$];
    if (!review.need_engines(8)) return;
    start();
    for (int p = 2; p <= 8; p++) begin
      tb_comm_cfg cc = hd_comm(p, p, chunk_code_for(p) > 1 ? chunk_code_for(p) : 1, 4, p % 3);
      env.create_comm(cc);
      comms.push_back(cc);
    end
    foreach (comms[i]) begin
      tb_coll coll;
      env.start_coll(comms[i], OPC_ALLREDUCE, DT_FP32, OP_SUM, 3 * 2048 + 700, 1'b0, 0, 0, 1'b0,
                     0, coll);
      colls.push_back(coll);
    end
    env.wait_all(150000);
    foreach (colls[i]) begin
      int hd_packets;
      int doubling_packets;
      check_shape(comms[i], colls[i], hd_packets, doubling_packets);
      if (hd_packets == 0 || doubling_packets == 0)
        tb_report::fail($sformatf(
                        "p=%0d: %0d halving-doubling and %0d doubling packets, expected both",
                        comms[i].nranks, hd_packets, doubling_packets));
      for (int rank = 0; rank < comms[i].nranks; rank++) begin
        review.check_resends(colls[i], rank);
        review.check_stamp(colls[i], rank);
        review.check_release(colls[i], rank);
      end
    end
    // a second round on 1 KiB chunks where p' allows them, one after the other
    for (int p = 2; p <= 8; p++) begin
      tb_comm_cfg cc = hd_comm(20 + p, p, 0, 2, p % 2);
      env.create_comm(cc);
      engines_coll(cc, 2 * 1024 + 300, 60000);
    end
  endtask

  // p = 9 to 17 against the peer model

  // The engine takes the fold survivor, the folded rank, the first survivor that does not
  // fold and the last rank of each size. Blocks are one line at p' = 16.
  task peer_sweep(int first, int last);
    start();
    env.sb.check_packets = 1'b0;
    for (int p = first; p <= last; p++) begin
      int folded = p - tb_cov::pow2_floor(p);
      int ranks[$] = '{0, 1, 2 * folded, p - 1};
      int code = chunk_code_for(p);
      foreach (ranks[i]) begin
        tb_comm_cfg cc;
        if (i > 0 && ranks[i] == ranks[i-1]) continue;
        if (folded == 0 && i == 1) continue;
        cc = review.peer_comm(100 + 4 * p + i, p, ranks[i]);
        cc.chunk_code = code;
        cc.window = 2;
        cc.hd_threshold = 0;
        env.create_comm(cc);
        peer_coll(cc, 2 * (1024 << code) + (1024 << code) / 2 + 36);
      end
    end
  endtask

  // in place

  task in_place();
    int sizes[3] = '{3, 4, 5};
    if (!review.need_engines(5)) return;
    start();
    foreach (sizes[i]) begin
      tb_comm_cfg cc = hd_comm(1 + i, sizes[i], 0, 4);
      env.create_comm(cc);
      engines_coll(cc, 4 * 1024 + 300, 60000, 1'b1);
      engines_coll(cc, 3 * 1024, 60000, 1'b1, 5);
    end
  endtask

  // FP8 sources, both destination formats

  task fp8();
    tb_tests_fp8 tests = new(env);
    int sizes[3] = '{2, 4, 5};
    if (!tests.need(5)) return;
    tests.start();
    env.transport.tx_log.delete();
    env.transport.log_tx = 1'b1;
    foreach (sizes[i]) begin
      tb_comm_cfg cc = hd_comm(1 + i, sizes[i], 0, 4);
      env.create_comm(cc);
      // 700 FP8 bytes widen to 2,800 FP32 bytes: two whole 1 KiB chunks and a trailing one
      foreach (tests.types[t]) begin
        for (int narrow = 0; narrow < 2; narrow++)
          tests.allreduce(cc, tests.types[t], narrow[0], 700, OP_SUM, 2, 0, 0, 1'b0, 60000);
      end
      tests.allreduce(cc, DT_FP8_E4M3, 1'b1, 512, OP_MAX, 1, 0, 0, 1'b1, 60000);
    end
  endtask

  // p' = 128

  // 16 KiB chunks at p' = 128 have blocks of one line and seven halving steps. The engine
  // plays ranks of 128 and of 131, whose three folds keep p' at 128.
  task p128();
    int cases[5][2] = '{'{128, 0}, '{128, 77}, '{128, 127}, '{131, 0}, '{131, 1}};
    start();
    env.sb.check_packets = 1'b0;
    foreach (cases[i]) begin
      tb_comm_cfg cc = review.peer_comm(10 + i, cases[i][0], cases[i][1]);
      cc.chunk_code = CHUNK_16K;
      cc.window = 2;
      cc.hd_threshold = 0;
      env.create_comm(cc);
      peer_coll(cc, 2 * 16384 + 3000, 150000);
    end
  endtask

  // 1 KiB chunks at p = 8, one-line blocks

  task one_kib_p8();
    if (!review.need_engines(8)) return;
    start();
    begin
      tb_comm_cfg cc = hd_comm(1, 8, 0, 8);
      env.create_comm(cc);
      engines_coll(cc, 5 * 1024 + 200, 100000);
      engines_coll(cc, 8 * 1024, 100000, 1'b0, 3, 77);
    end
  endtask

  // a trailing chunk of a halving-doubling collective

  // The trailing chunk sends its own length at the doubling steps only, and with more than
  // C / 2 bytes it needs the larger buffers of the reservation.
  task trailing_doubling();
    int tails[3] = '{4, 900, 1500};
    if (!review.need_engines(4)) return;
    start();
    foreach (tails[i]) begin
      tb_comm_cfg cc = hd_comm(1 + i, 4, 1, 3);
      tb_coll coll;
      int hd_packets;
      int doubling_packets;
      int trailing_seen = 0;
      env.create_comm(cc);
      env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 3 * 2048 + tails[i], 1'b0, 0, 0, 1'b0, 0,
                     coll);
      env.wait_expects(coll.expects, 60000);
      check_shape(cc, coll, hd_packets, doubling_packets);
      foreach (env.transport.tx_log[k]) begin
        tb_packet pkt = env.transport.tx_log[k];
        if (pkt.hdr.pkt_type == PKT_DATA && tb_tests_review::same_coll(pkt.hdr, coll) &&
            int'(pkt.hdr.chunk) == 3)
          trailing_seen++;
      end
      // four ranks, two doubling steps each
      if (trailing_seen != 8)
        tb_report::fail($sformatf("tail of %0d bytes: %0d packets of chunk 3, expected 8", tails[i],
                                  trailing_seen));
      if (hd_packets != 3 * 4 * 4)
        tb_report::fail($sformatf("tail of %0d bytes: %0d halving-doubling packets, expected 48",
                                  tails[i], hd_packets));
      for (int rank = 0; rank < 4; rank++) review.check_release(coll, rank);
      erm_dpi_coll_free(coll.model);
      coll.model = null;
    end
  endtask

  // the threshold

  // A vector of exactly the threshold runs fold and recursive doubling on every chunk, and one
  // four bytes longer runs halving-doubling on its whole chunks.
  task threshold();
    int sizes[2] = '{2, 4};
    if (!review.need_engines(4)) return;
    start();
    foreach (sizes[i]) begin
      for (int above = 0; above < 2; above++) begin
        tb_comm_cfg cc = hd_comm(1 + 2 * i + above, sizes[i], 1, 4);
        tb_coll coll;
        int hd_packets;
        int doubling_packets;
        int length = 4 * 2048 + 4 * above;
        cc.hd_threshold = 4 * 2048;
        env.create_comm(cc);
        env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length, 1'b0, 0, 0, 1'b0, 0, coll);
        env.wait_expects(coll.expects, 60000);
        check_shape(cc, coll, hd_packets, doubling_packets);
        if ((hd_packets != 0) != (above != 0))
          tb_report::fail($sformatf(
                          "p=%0d, %0d bytes against a threshold of %0d: %0d halving-doubling packets",
                          sizes[i], length, cc.hd_threshold, hd_packets));
        if ((erm_dpi_coll_info(coll.model, INFO_HD) != 0) != (above != 0))
          tb_report::fail($sformatf("p=%0d, %0d bytes: the model's choice of algorithm differs",
                                    sizes[i], length));
        erm_dpi_coll_free(coll.model);
        coll.model = null;
      end
    end
  endtask

  // retries on every step

  // The engine's pool takes nothing (quota 0), and the peer refuses every send of chunk 0
  // once. The peer first runs far ahead, so its packets reach the engine before the posts,
  // then far behind, refusing whatever comes before it starts.
  task retry_every_step();
    int cases[2][2] = '{'{8, 5}, '{5, 0}};
    start();
    env.sb.check_packets = 1'b0;
    foreach (cases[i]) begin
      for (int late = 0; late < 2; late++) begin
        int nranks = cases[i][0];
        int rank = cases[i][1];
        int levels = log2_of(tb_cov::pow2_floor(nranks));
        tb_comm_cfg cc = review.peer_comm(20 + 2 * i + late, nranks, rank);
        tb_coll coll;
        int unsigned retried;
        int steps[$];
        cc.chunk_code = 0;
        cc.window = 4;
        cc.quota = 0;
        cc.hd_threshold = 0;
        env.create_comm(cc);
        early.peer_defaults();
        early.peer_start(cc, 3 * 1024 + 200, coll);
        // The schedule's sends of chunk 0, every step the engine has for it but the post-fold.
        // The folded rank posts its post-fold receive with its fold send, so it never refuses
        // the post-fold.
        for (int k = 0; k < env.peer.count; k++)
          if (env.peer.outgoing[k] != 0 && int'(env.peer.hdr[k].chunk) == 0 &&
              int'(env.peer.hdr[k].step) != STEP_POSTFOLD)
            steps.push_back(int'(env.peer.hdr[k].step));
        foreach (steps[s]) env.peer.refuse[tb_peer::step_key(steps[s], 0)] = 1'b1;
        if (late != 0) begin
          env.peer.hold_until = tb_cycle + SKEW;
          env.peer.refuse_until = env.peer.hold_until;
        end else begin
          for (int step = 0; step < 64; step++) env.peer.early_step[step] = 1'b1;
          env.sb.allow_unknown_packets = 1'b1;
          review.idle(SKEW);
        end
        env.post_member(cc, coll, 0);
        env.sb.allow_unknown_packets = 1'b0;
        early.peer_finish(cc, coll, 100000);
        foreach (steps[s]) begin
          if (early.engine_packet(coll, steps[s], 0, 1'b1) == null)
            tb_report::fail($sformatf("p=%0d rank %0d %s: step %0d of chunk 0 was not resent",
                                      nranks, rank, late ? "late" : "early", steps[s]));
        end
        if (steps.size() < 2 * levels)
          tb_report::fail($sformatf("p=%0d rank %0d: chunk 0 has %0d sends, fewer than %0d",
                                    nranks, rank, steps.size(), 2 * levels));
        review.count(0, cc.comm, CNT_RETRY_SENT, retried);
        if (late == 0 && retried == 0)
          tb_report::fail($sformatf("p=%0d rank %0d: the early peer's data was never refused",
                                    nranks, rank));
        early.expect_no_duplicate(cc.comm);
        early.peer_defaults();
        env.peer.model = null;
        erm_dpi_coll_free(coll.model);
        coll.model = null;
      end
    end
  endtask

  // early step-0 send refused after the later steps were posted

  // Two ranks, quota 0, one 4 KiB chunk. Rank 1's kept half loads 4,000 cycles late, so it
  // refuses everything at first. Rank 0's given-up half reads 2,500 cycles late, so rank 0
  // combines rank 1's early send and posts allgather step 0 long before its own early send
  // reaches rank 1. The retry for that send then finds rank 0 at its last step, and rank 0
  // must answer it with the same half read again from host memory.
  task early_retry_late_load();
    tb_comm_cfg cc;
    tb_coll coll;
    tb_packet early_send = null;
    tb_packet gather_send = null;
    tb_packet retry = null;
    tb_packet resend = null;
    longint unsigned refetch = 0;
    int half = 2048;
    start();
    cc = env.make_comm(1, 2);
    cc.chunk_code = 2;
    cc.window = 2;
    cc.quota = 0;
    cc.hd_threshold = 0;
    env.create_comm(cc);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4096);
    env.mem[cc.engines[0]].add_slow(coll.src[0] + half, half, 2500);
    env.mem[cc.engines[1]].add_slow(coll.src[1] + half, half, 4000);
    env.post_member(cc, coll, 0);
    env.post_member(cc, coll, 1);
    env.wait_expects(coll.expects, 60000);

    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (!tb_tests_review::same_coll(pkt.hdr, coll)) continue;
      if (pkt.src == cc.engines[0] && pkt.hdr.pkt_type == PKT_DATA && int'(pkt.hdr.step) == 1) begin
        if (!pkt.hdr.flags[HDR_FLAG_RESEND] && early_send == null) early_send = pkt;
        if (pkt.hdr.flags[HDR_FLAG_RESEND] && resend == null) resend = pkt;
      end
      if (pkt.src == cc.engines[0] && pkt.hdr.pkt_type == PKT_DATA &&
          int'(pkt.hdr.step) == STEP_ALLGATHER_BASE && !pkt.hdr.flags[HDR_FLAG_RESEND] &&
          gather_send == null)
        gather_send = pkt;
      if (pkt.src == cc.engines[1] && pkt.hdr.pkt_type == PKT_RETRY && int'(pkt.hdr.step) == 1 &&
          retry == null)
        retry = pkt;
    end
    if (retry != null) begin
      foreach (env.mem[cc.engines[0]].read_log_addr[i]) begin
        longint unsigned addr = env.mem[cc.engines[0]].read_log_addr[i];
        if (env.mem[cc.engines[0]].read_log_cycle[i] > retry.delivered_cycle &&
            addr >= coll.src[0] + half && addr < coll.src[0] + 2 * half && refetch == 0)
          refetch = env.mem[cc.engines[0]].read_log_cycle[i];
      end
    end
    $display("EARLY_RETRY early send at %0d, allgather step 0 send at %0d, retry in at %0d, refetch at %0d, resend at %0d",
             early_send == null ? 0 : early_send.sent_cycle,
             gather_send == null ? 0 : gather_send.sent_cycle,
             retry == null ? 0 : retry.delivered_cycle, refetch,
             resend == null ? 0 : resend.sent_cycle);
    if (early_send == null || gather_send == null || retry == null || retry.delivered_cycle == 0)
      tb_report::fail("the early step-0 send of rank 0 was not refused, the case was missed");
    else if (retry.delivered_cycle < gather_send.sent_cycle)
      tb_report::fail("the retry came before rank 0 had posted allgather step 0, the case was missed");
    else if (resend == null) tb_report::fail("rank 0 did not answer the late retry");
    else if (refetch == 0 || refetch > resend.sent_cycle)
      tb_report::fail("rank 0's resend was not read again from host memory");
    for (int rank = 0; rank < 2; rank++) begin
      review.check_resends(coll, rank);
      review.check_release(coll, rank);
    end
    erm_dpi_coll_free(coll.model);
    coll.model = null;
  endtask

  // post-fold

  // The fold survivor sends each final chunk as one post-fold packet of the chunk's length,
  // from scratch, and never reads its destination. p = 3, 5 and 7 run on engines and p = 9
  // and 17 against the peer model, with FP8 sources on the AI build.
  task postfold();
    int sizes[3] = '{3, 5, 7};
    tb_tests_fp8 fp8_tests = new(env);
    if (!review.need_engines(7)) return;
    if (cfg.ai_build) fp8_tests.start();
    else start();
    env.transport.tx_log.delete();
    env.transport.log_tx = 1'b1;
    for (int e = 0; e < env.n; e++) env.mem[e].log_reads = 1'b1;
    foreach (sizes[i]) begin
      tb_comm_cfg cc = hd_comm(1 + i, sizes[i], 0, 4);
      env.create_comm(cc);
      postfold_coll(cc, fp8_tests, 2 * 1024 + 400, 60000);
    end
    env.sb.check_packets = 1'b0;
    foreach (sizes[i]) begin
      int p = i == 0 ? 9 : 17;
      if (i == 2) break;
      for (int rank = 0; rank < 2; rank++) begin
        tb_comm_cfg cc = review.peer_comm(10 + 2 * i + rank, p, rank);
        cc.chunk_code = chunk_code_for(p);
        cc.window = 2;
        cc.hd_threshold = 0;
        env.create_comm(cc);
        postfold_coll(cc, fp8_tests, 2 * (1024 << cc.chunk_code) + 400, 100000);
      end
    end
  endtask

  task postfold_coll(tb_comm_cfg cc, tb_tests_fp8 fp8_tests, int length, int unsigned limit);
    tb_coll coll;
    int chunk_bytes = 1024 << cc.chunk_code;
    int fold_engine = cc.peer_rank >= 0 ? (cc.peer_rank == 0 ? cc.engines[0] : -1) : cc.engines[0];
    int postfolds = 0;
    if (cfg.ai_build) begin
      // FP8 sources widen four to one, so a quarter of the length gives the same FP32 chunks
      coll = tb_fp8::prepare(env, cc, DT_FP8_E4M3, OP_SUM, length / 4, 1'b1);
      fp8_tests.post(cc, coll);
    end else begin
      coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
      if (cc.peer_rank >= 0) begin
        erm_dpi_coll_set_key(coll.model, cc.comm, cc.gen, 0);
        early.peer_defaults();
        env.peer.setup(coll.model, cc.peer_rank, 0);
        env.post_member(cc, coll, 0);
      end else begin
        for (int rank = 0; rank < cc.nranks; rank++) env.post_member(cc, coll, rank);
      end
    end
    if (cc.peer_rank >= 0) begin
      env.wait_expects('{coll.expects[cc.peer_rank]}, limit);
      if (env.peer.missing_sends() != 0)
        tb_report::fail($sformatf("p=%0d rank %0d: %0d sends never seen", cc.nranks, cc.peer_rank,
                                  env.peer.missing_sends()));
    end else begin
      env.wait_expects(coll.expects, limit);
    end

    // the fold survivor's post-fold packets, and no read of its destination
    if (fold_engine >= 0) begin
      foreach (env.transport.tx_log[i]) begin
        tb_packet pkt = env.transport.tx_log[i];
        if (pkt.src != fold_engine || pkt.hdr.pkt_type != PKT_DATA ||
            !tb_tests_review::same_coll(pkt.hdr, coll) || int'(pkt.hdr.step) != STEP_POSTFOLD ||
            pkt.hdr.flags[HDR_FLAG_RESEND])
          continue;
        postfolds++;
        if (!cfg.ai_build && chunk_runs_hd(cc, length, int'(pkt.hdr.chunk)) &&
            int'(pkt.hdr.payload_bytes) != chunk_bytes)
          tb_report::fail($sformatf("p=%0d: post-fold of %0d bytes, expected one packet of %0d: %s",
                                    cc.nranks, pkt.hdr.payload_bytes, chunk_bytes,
                                    hdr_string(pkt.hdr)));
      end
      if (postfolds != erm_dpi_coll_info(coll.model, INFO_CHUNKS))
        tb_report::fail($sformatf("p=%0d: %0d post-fold packets for %0d chunks", cc.nranks,
                                  postfolds, erm_dpi_coll_info(coll.model, INFO_CHUNKS)));
      foreach (env.mem[fold_engine].read_log_addr[i]) begin
        longint unsigned addr = env.mem[fold_engine].read_log_addr[i];
        longint unsigned dst = coll.dst[cc.peer_rank >= 0 ? cc.peer_rank : 0];
        if (addr + LINE_BYTES > dst && addr < dst + longint'(erm_dpi_coll_info(coll.model,
                                                                               INFO_DST_BYTES)))
          tb_report::fail($sformatf("p=%0d: the fold survivor read its destination at %0h",
                                    cc.nranks, addr));
      end
    end
    if (cc.peer_rank >= 0) env.peer.model = null;
    erm_dpi_coll_free(coll.model);
    coll.model = null;
  endtask

  // the reservation with a trailing chunk

  // The reservation of the interface, Admission and scratch, for one rank.
  static function int spec_pages(tb_comm_cfg cc, int rank, int length);
    int pow2 = tb_cov::pow2_floor(cc.nranks);
    int folded = cc.nranks - pow2;
    int chunk_bytes = 1024 << cc.chunk_code;
    int chunks = (length + chunk_bytes - 1) / chunk_bytes;
    int whole = length / chunk_bytes;
    int tail = length - whole * chunk_bytes;
    int buffer = ((length < chunk_bytes ? length : chunk_bytes) + 1023) / 1024;
    bit hd = length > cc.hd_threshold && pow2 >= 2 && chunk_bytes >= 128 * pow2 && whole > 0;
    bit fold_survivor = rank < 2 * folded && rank % 2 == 0;
    bit folded_rank = rank < 2 * folded && rank % 2 == 1;
    int trailing;
    int buffers;
    if (!hd || folded_rank) begin
      buffers = cc.window < 2 * chunks ? cc.window : 2 * chunks;
      return buffers * buffer;
    end
    if (tail == 0) trailing = 0;
    else if (fold_survivor || tail <= chunk_bytes / 2) trailing = 2;
    else trailing = 4;
    buffers = cc.window < whole ? cc.window : whole;
    if (trailing > buffers) buffers = trailing;
    return buffers * (fold_survivor ? (chunk_bytes + 1023) / 1024 : (chunk_bytes + 2047) / 2048);
  endfunction

  // FREE_COUNT once the engine's pages have settled after an admission
  task settled_pages(int e, int free_before, output int pages);
    bit [31:0] value;
    int last = -1;
    int stable = 0;
    longint unsigned start_cycle = tb_cycle;
    pages = -1;
    while (tb_cycle - start_cycle < 20000) begin
      env.sw[e].reg_read(tb_tests_errors::REG_FREE_COUNT, value);
      if (int'(value[8:0]) != free_before && int'(value[8:0]) == last) stable++;
      else stable = 0;
      last = int'(value[8:0]);
      if (stable >= 20) begin
        pages = free_before - last;
        return;
      end
      review.idle(16);
    end
  endtask

  // p = 3 with 16 KiB chunks: the fold survivor, the folded rank and a survivor that does not
  // fold, each admitted alone so that FREE_COUNT shows its reservation. Trailing chunks of 9
  // and 13 KiB are longer than C / 2, and the short vector has one whole chunk and W = 16.
  task trailing_reservation();
    int lengths[5] = '{4 * 16384 + 9 * 1024, 4 * 16384 + 9 * 1024, 4 * 16384 + 13 * 1024,
                       4 * 16384 + 13 * 1024, 16384 + 3 * 1024};
    int windows[5] = '{2, 3, 2, 3, 16};
    if (!review.need_engines(3)) return;
    start();
    foreach (lengths[i]) begin
      tb_comm_cfg cc = hd_comm(1 + i, 3, CHUNK_16K, windows[i]);
      env.create_comm(cc);
      // each rank in turn goes first, alone on its engine
      for (int first = 0; first < 3; first++) begin
        tb_coll coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, lengths[i]);
        int want = spec_pages(cc, first, lengths[i]);
        int seen;
        bit [31:0] value;
        env.sw[cc.engines[first]].reg_read(tb_tests_errors::REG_FREE_COUNT, value);
        env.post_member(cc, coll, first);
        settled_pages(cc.engines[first], int'(value[8:0]), seen);
        $display("RESERVATION %0d bytes, W = %0d, rank %0d: %0d pages, the interface gives %0d",
                 lengths[i], windows[i], first, seen, want);
        if (seen != want)
          tb_report::fail($sformatf("%0d bytes, W = %0d, rank %0d: %0d pages reserved, expected %0d",
                                    lengths[i], windows[i], first, seen, want));
        for (int rank = 0; rank < 3; rank++) if (rank != first) env.post_member(cc, coll, rank);
        env.wait_expects(coll.expects, 100000);
        erm_dpi_coll_free(coll.model);
        coll.model = null;
      end
    end
  endtask

  // destroy and watchdog with chunks at different steps

  // Engine 0 at rank 5 of eight, 1 KiB chunks, four chunks in flight. The peer never sends
  // its packet of chunk 0 at allgather step 1, of chunk 1 at halving step 1, of chunk 2 at
  // halving step 0 and of chunk 3 at allgather step 0, so each chunk stops at its own step.
  // Then a destroy, or the watchdog, ends the context, and the abort entry and the pages must
  // come within the bound.
  task mixed_steps(bit by_destroy);
    tb_tests_destroy destroys = new(env);
    tb_comm_cfg cc;
    tb_coll coll;
    tb_raw_coll raw;
    int stops[4][2] = '{'{34, 0}, '{2, 1}, '{1, 2}, '{33, 3}};
    int unsigned limit = 2000;
    int pages;
    bit [31:0] value;
    destroys.start();
    env.sb.check_packets = 1'b0;
    cc = review.peer_comm(30, 8, 5);
    cc.chunk_code = 0;
    cc.window = 4;
    cc.hd_threshold = 0;
    env.create_comm(cc);
    destroys.read_free(0, value);
    pages = int'(value[8:0]);
    early.peer_defaults();
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4 * 1024);
    erm_dpi_coll_set_key(coll.model, cc.comm, cc.gen, 0);
    env.peer.setup(coll.model, 5, 0);
    foreach (stops[i])
      env.peer.release_on[tb_peer::step_key(stops[i][0], stops[i][1])] = tb_peer::step_key(62, 0);
    raw = new();
    raw.engine = 0;
    raw.comm = cc.comm;
    raw.length = coll.length;
    raw.src = coll.src[5];
    raw.dst = coll.dst[5];
    raw.src_watch = destroys.errors.monitor[0].watch(raw.src, raw.length);
    raw.dst_watch = destroys.errors.monitor[0].watch(raw.dst, raw.length);
    if (!by_destroy) env.sw[0].reg_write(REG_WATCHDOG_LIMIT, limit);
    env.post_member(cc, coll, 0);
    raw.ex = coll.expects[5];
    raw.ex.allowed = '{by_destroy ? ST_ABORT_DESTROY : ST_ABORT_WATCHDOG};
    destroys.victims.push_back(raw);

    // every chunk has sent its packet of the step it stops at
    foreach (stops[i]) review.wait_sent(stops[i][0], stops[i][1], 20000);
    review.idle(300);
    if (by_destroy) begin
      destroys.destroy(cc.comm, pages, tb_tests_destroy::BLOCKS);
      destroys.report("hd_mixed_steps", 1'b1);
    end else begin
      watchdog_bound(coll, raw, limit, pages, destroys.effective);
    end
    destroys.check_victims(3, by_destroy ? ST_ABORT_DESTROY : ST_ABORT_WATCHDOG);
    early.peer_defaults();
    env.peer.model = null;
    env.sw[0].reg_write(REG_WATCHDOG_LIMIT, tb_tests_review::WATCHDOG_DEFAULT);
    env.check_idle(0);
  endtask

  // The watchdog fires between the limit and the limit + 256 cycles after the last progress,
  // which comes no earlier than the last packet or host response of the context, and the
  // abort entry and the pages then follow within the destroy bound.
  task watchdog_bound(tb_coll coll, tb_raw_coll raw, int unsigned limit, int pages,
                      output longint unsigned written);
    longint unsigned last_activity = 0;
    longint unsigned free_at = 0;
    bit [31:0] value;
    env.wait_expects('{raw.ex}, 20000);
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src == 0 && pkt.hdr.pkt_type == PKT_DATA && tb_tests_review::same_coll(pkt.hdr, coll)
          && pkt.last_tx_cycle > last_activity)
        last_activity = pkt.last_tx_cycle;
    end
    foreach (env.peer.released_pkt[i])
      if (env.peer.released_pkt[i].delivered_cycle > last_activity)
        last_activity = env.peer.released_pkt[i].delivered_cycle;
    if (raw.src_watch.last_response > last_activity) last_activity = raw.src_watch.last_response;
    if (raw.dst_watch.last_response > last_activity) last_activity = raw.dst_watch.last_response;
    written = env.mem[0].cpl_write_cycle.exists(raw.ex.tag) ? env.mem[0].cpl_write_cycle[raw.ex.tag]
        : raw.ex.done_cycle;
    while (free_at == 0 && tb_cycle - written < 20000) begin
      env.sw[0].reg_read(tb_tests_errors::REG_FREE_COUNT, value);
      if (int'(value[8:0]) == pages && int'(value[22:16]) == tb_tests_destroy::BLOCKS)
        free_at = tb_cycle;
    end
    $display("WATCHDOG mixed steps: last activity at %0d, abort entry %0d cycles later, pages back %0d cycles after the entry",
             last_activity, written - last_activity, free_at == 0 ? 0 : free_at - written);
    if (written < last_activity + limit)
      tb_report::fail($sformatf("the watchdog fired %0d cycles after the last activity, limit %0d",
                                written - last_activity, limit));
    if (written > last_activity + limit + 256 + tb_tests_destroy::BOUND)
      tb_report::fail($sformatf(
                      "abort entry %0d cycles after the last activity, limit %0d + 256 + %0d",
                      written - last_activity, limit, tb_tests_destroy::BOUND));
    if (free_at == 0 || free_at > written + tb_tests_destroy::BOUND)
      tb_report::fail("the pages were not back within the bound of the abort entry");
  endtask
endclass
