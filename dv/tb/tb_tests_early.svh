// Directed tests of early halving step-0 sends and per-pair release in each chunk
class tb_tests_early;
  tb_env env;
  tb_cfg cfg;
  tb_tests_review review;

  localparam int unsigned SKEW = 1100;
  localparam int unsigned SLOT_HOLDOFF = 400;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    review = new(env);
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "hd_early_fold_survivor",
        "hd_early_fold_survivor_p9",
        "hd_early_fold_survivor_p17",
        "hd_early_in_place",
        "allgather_retry_own_block",
        "hd_release_recv_slot_busy",
        "hd_early_send_retry_order"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_early tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "hd_early_fold_survivor": fold_survivor_engines();
      "hd_early_fold_survivor_p9": fold_survivor_peer(9, 40);
      "hd_early_fold_survivor_p17": fold_survivor_peer(17, 50);
      "hd_early_in_place": in_place();
      "allgather_retry_own_block": own_block();
      "hd_release_recv_slot_busy": recv_slot_busy();
      "hd_early_send_retry_order": retry_order();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  // common steps

  // A read of a source line after its completion would show in the host read log.
  task start();
    review.start();
    for (int e = 0; e < env.n; e++) env.mem[e].log_reads = 1'b1;
  endtask

  function void peer_defaults();
    env.peer.hold_until = 0;
    env.peer.early_step.delete();
    env.peer.release_on.delete();
    env.peer.refuse.delete();
    env.peer.refuse_until = 0;
    env.peer.retry_delay = 0;
  endfunction

  function int packets_of(tb_coll coll, pkt_type_e kind, int step = -1, bit resend = 1'b0);
    int total = 0;
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.hdr.pkt_type != kind || !tb_tests_review::same_coll(pkt.hdr, coll)) continue;
      if (step >= 0 && int'(pkt.hdr.step) != step) continue;
      if (kind == PKT_DATA && pkt.hdr.flags[HDR_FLAG_RESEND] != resend) continue;
      total++;
    end
    return total;
  endfunction

  // the engine's first send or resend of one step and chunk, null when none left
  function tb_packet engine_packet(tb_coll coll, int step, int chunk, bit resend);
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.hdr.pkt_type != PKT_DATA || !tb_tests_review::same_coll(pkt.hdr, coll)) continue;
      if (int'(pkt.hdr.step) == step && int'(pkt.hdr.chunk) == chunk &&
          pkt.hdr.flags[HDR_FLAG_RESEND] == resend)
        return pkt;
    end
    return null;
  endfunction

  function tb_packet peer_released(int step, int chunk);
    longint unsigned key = tb_peer::step_key(step, chunk);
    if (!env.peer.in_index.exists(key) || !env.peer.released_pkt.exists(env.peer.in_index[key]))
      return null;
    return env.peer.released_pkt[env.peer.in_index[key]];
  endfunction

  function tb_packet peer_retry(int step, int chunk);
    foreach (env.peer.retries_out[i]) begin
      tb_packet pkt = env.peer.retries_out[i];
      if (int'(pkt.hdr.step) == step && int'(pkt.hdr.chunk) == chunk) return pkt;
    end
    return null;
  endfunction

  // A collective of engine 0 against the peer model, which is set up before the post so
  // that it can run ahead. Each communicator runs one collective, so its sequence number is 0.
  task peer_start(tb_comm_cfg cc, int length, output tb_coll coll);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
    erm_dpi_coll_set_key(coll.model, cc.comm, cc.gen, 0);
    env.peer.setup(coll.model, cc.peer_rank, 0);
  endtask

  task peer_finish(tb_comm_cfg cc, tb_coll coll, int unsigned limit);
    int rank = cc.peer_rank;
    env.wait_expects('{coll.expects[rank]}, limit);
    if (env.peer.missing_sends() != 0)
      tb_report::fail($sformatf(
                      "comm %0d rank %0d: %0d sends never seen",
                      cc.comm,
                      rank,
                      env.peer.missing_sends()
                      ));
    if (env.peer.unanswered_refusals() != 0)
      tb_report::fail($sformatf(
                      "comm %0d rank %0d: %0d refused packets never resent",
                      cc.comm,
                      rank,
                      env.peer.unanswered_refusals()
                      ));
    review.check_stamp(coll, rank);
    check_peer_resends(coll);
    review.check_release(coll, rank);
  endtask

  // Every retry the peer sent got exactly one resend of the named packet.
  function void check_peer_resends(tb_coll coll);
    int retries[longint unsigned];
    int resends[longint unsigned];
    foreach (env.peer.retries_out[i]) begin
      tb_packet pkt = env.peer.retries_out[i];
      longint unsigned key = tb_peer::step_key(int'(pkt.hdr.step), int'(pkt.hdr.chunk));
      if (!tb_tests_review::same_coll(pkt.hdr, coll)) continue;
      retries[key] = retries.exists(key) ? retries[key] + 1 : 1;
    end
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      longint unsigned key = tb_peer::step_key(int'(pkt.hdr.step), int'(pkt.hdr.chunk));
      if (pkt.hdr.pkt_type != PKT_DATA || !pkt.hdr.flags[HDR_FLAG_RESEND] ||
          !tb_tests_review::same_coll(pkt.hdr, coll))
        continue;
      resends[key] = resends.exists(key) ? resends[key] + 1 : 1;
    end
    foreach (retries[key]) begin
      int resent = resends.exists(key) ? resends[key] : 0;
      if (resent != retries[key])
        tb_report::fail($sformatf(
                        "%0d resends of step %0d chunk %0d after %0d retries of the peer",
                        resent,
                        key >> 32,
                        key[31:0],
                        retries[key]
                        ));
    end
  endfunction

  task expect_no_duplicate(int comm);
    int unsigned duplicates;
    review.count(0, comm, CNT_DUPLICATE, duplicates);
    if (duplicates != 0)
      tb_report::fail($sformatf("comm %0d: %0d packets counted DUPLICATE", comm, duplicates));
  endtask

  // fold survivors keep the old order

  // p = 5 on five engines with quota 0: rank 0 is the fold survivor, so ranks 0 and 3 keep the
  // old order at halving step 0 while ranks 2 and 4 may send early. One rank at a time posts
  // far ahead of or behind the others.
  task fold_survivor_engines();
    tb_comm_cfg cc;
    int skewed[3] = '{3, 0, 4};
    bit late[3] = '{1'b0, 1'b1, 1'b0};
    if (!review.need_engines(5)) return;
    start();
    cc = env.make_comm(1, 5);
    cc.hd_threshold = 0;
    cc.window = 4;
    cc.chunk_code = 0;
    cc.quota = 0;
    env.create_comm(cc);
    foreach (skewed[i]) begin
      tb_coll coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4 * 1024 + 512);
      if (!late[i]) begin
        env.post_member(cc, coll, skewed[i]);
        review.idle(SKEW);
      end
      for (int rank = 0; rank < 5; rank++) if (rank != skewed[i]) env.post_member(cc, coll, rank);
      if (late[i]) begin
        review.idle(SKEW);
        env.post_member(cc, coll, skewed[i]);
      end
      env.wait_expects(coll.expects, 200000);
      if (packets_of(coll, PKT_RETRY) == 0)
        tb_report::fail($sformatf("p=5, rank %0d %s: no packet was refused", skewed[i],
                                  late[i] ? "late" : "early"));
      for (int rank = 0; rank < 5; rank++) begin
        review.check_stamp(coll, rank);
        review.check_resends(coll, rank);
      end
      for (int rank = 0; rank < 5; rank++) review.check_release(coll, rank);
      erm_dpi_coll_free(coll.model);
      coll.model = null;
    end
  endtask

  // The engine plays the fold survivor, the folded rank, the survivor whose step-0 partner is
  // the fold survivor, and the last rank, whose step-0 pair may go early. The peer starts far
  // ahead of the engine, or far behind it and refuses whatever arrives before it starts.
  // A late peer starts SKEW cycles after the engine's first data packet, because a step-0
  // send facing the fold survivor leaves only after the command fetch, the load of the kept
  // half and the read of the half it gives up. The fold survivor sends nothing before the
  // folded rank's data, so for it the peer starts SKEW cycles after the post.
  task fold_survivor_peer(int nranks, int comm_base);
    int pow2 = nranks >= 16 ? 16 : 8;
    int ranks[4] = '{0, 1, pow2 / 2 + 1, nranks - 1};
    start();
    env.sb.check_packets = 1'b0;
    foreach (ranks[i]) begin
      for (int late = 0; late < 2; late++) begin
        tb_comm_cfg cc = review.peer_comm(comm_base + 2 * i + late, nranks, ranks[i]);
        tb_coll coll;
        int unsigned engine_retries = env.peer.retries_seen;
        int unsigned peer_retries = env.peer.retries_sent;
        cc.hd_threshold = 0;
        cc.chunk_code = pow2 >= 16 ? 1 : 0;
        cc.window = 4;
        cc.quota = 0;
        env.create_comm(cc);
        peer_defaults();
        if (late != 0) begin
          env.peer.hold_until = NEVER;
          env.peer.refuse_until = NEVER;
        end else begin
          env.peer.early_step[0] = 1'b1;
          env.peer.early_step[1] = 1'b1;
        end
        // the engine refuses the early peer's data before the collective is posted here
        env.sb.allow_unknown_packets = late == 0;
        peer_start(cc, 4 * (1024 << cc.chunk_code) + (512 << cc.chunk_code) + 100, coll);
        if (erm_dpi_coll_info(coll.model, INFO_HD) == 0)
          tb_report::fail($sformatf("p=%0d: the collective does not run halving-doubling", nranks));
        if (late == 0) review.idle(SKEW);
        env.post_member(cc, coll, 0);
        env.sb.allow_unknown_packets = 1'b0;
        if (late != 0) begin
          if (ranks[i] != 0) wait_first_send(coll, 20000);
          review.idle(SKEW);
          env.peer.hold_until = tb_cycle;
          env.peer.refuse_until = tb_cycle;
        end
        peer_finish(cc, coll, 100000);
        // the folded rank receives only the post-fold, which cannot come early
        if (late == 0 && ranks[i] != 1 && env.peer.retries_seen == engine_retries)
          tb_report::fail($sformatf("p=%0d rank %0d: the engine refused nothing of the early peer",
                                    nranks, ranks[i]));
        // the fold survivor sends nothing before the folded rank's data has come
        if (late != 0 && ranks[i] != 0 && env.peer.retries_sent == peer_retries)
          tb_report::fail($sformatf("p=%0d rank %0d: the late peer refused nothing", nranks,
                                    ranks[i]));
        peer_defaults();
        erm_dpi_coll_free(coll.model);
        coll.model = null;
      end
    end
  endtask

  task wait_first_send(tb_coll coll, int unsigned limit);
    longint unsigned start_cycle = tb_cycle;
    while (packets_of(coll, PKT_DATA) == 0) begin
      if (tb_cycle - start_cycle > limit) begin
        tb_report::fail($sformatf("comm %0d: the engine sent no data within %0d cycles",
                                  coll.comm, limit));
        return;
      end
      @(posedge env.ctl.clk);
    end
  endtask

  // in-place bandwidth run

  // Eight ranks, 1 MiB FP32 in place on 16 KiB chunks. A quota of one chunk refuses many
  // early step-0 sends, whose resends read the source lines that the last allgather step of
  // the same chunk overwrites. The scoreboard compares every resent payload.
  task in_place();
    tb_comm_cfg cc;
    tb_coll coll;
    int resent;
    if (!review.need_engines(8)) return;
    start();
    cc = env.make_comm(1, 8);
    cc.chunk_code = CHUNK_16K;
    cc.window = 12;
    cc.hd_threshold = 64 * 1024;
    cc.quota = 16;
    env.create_comm(cc);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 1 << 20, 1'b0, 0, 0, 1'b1);
    if (erm_dpi_coll_info(coll.model, INFO_HD) == 0)
      tb_report::fail("the collective does not run halving-doubling");
    for (int rank = 0; rank < 8; rank++) env.post_member(cc, coll, rank);
    env.wait_expects(coll.expects, cfg.timeout_cycles);
    resent = packets_of(coll, PKT_DATA, 1, 1'b1);
    $display("IN_PLACE %0d retries, %0d halving step-0 resends, %0d resends in all",
             packets_of(coll, PKT_RETRY), resent, packets_of(coll, PKT_DATA, -1, 1'b1));
    if (resent == 0) tb_report::fail("no halving step-0 send was refused");
    for (int rank = 0; rank < 8; rank++) begin
      review.check_resends(coll, rank);
      review.check_stamp(coll, rank);
      review.check_release(coll, rank);
    end
    erm_dpi_coll_free(coll.model);
    coll.model = null;
  endtask

  // own block refused at two allgather steps

  // p' = 8, ranks 5 and 2, four chunks of 1 KiB. The peer refuses the allgather step-0 and
  // step-1 sends of chunks 0 and 1 once, so two resends of one chunk are owed one after the
  // other while its step-2 send waits.
  task own_block();
    int cases[2] = '{5, 2};
    start();
    env.sb.check_packets = 1'b0;
    env.sw[0].reg_write(REG_RETRY_HOLDOFF, 1000);
    foreach (cases[i]) begin
      int rank = cases[i];
      tb_comm_cfg cc = review.peer_comm(60 + i, 8, rank);
      tb_coll coll;
      cc.hd_threshold = 0;
      cc.window = 4;
      env.create_comm(cc);
      peer_defaults();
      for (int chunk = 0; chunk < 2; chunk++) begin
        env.peer.refuse[tb_peer::step_key(33, chunk)] = 1'b1;
        env.peer.refuse[tb_peer::step_key(34, chunk)] = 1'b1;
      end
      peer_start(cc, 4 * 1024, coll);
      env.post_member(cc, coll, 0);
      peer_finish(cc, coll, 100000);
      for (int chunk = 0; chunk < 2; chunk++) begin
        for (int step = 33; step <= 34; step++) begin
          tb_packet resend = engine_packet(coll, step, chunk, 1'b1);
          tb_packet next = engine_packet(coll, step + 1, chunk, 1'b0);
          if (resend == null)
            tb_report::fail($sformatf("rank %0d: no resend of step %0d chunk %0d", rank, step,
                                      chunk));
          else if (next == null)
            tb_report::fail($sformatf("rank %0d: no step %0d send of chunk %0d", rank, step + 1,
                                      chunk));
        end
      end
      expect_no_duplicate(cc.comm);
      peer_defaults();
      erm_dpi_coll_free(coll.model);
      coll.model = null;
    end
  endtask

  // a chunk slot held by an open pair

  // p' = 8, rank 5, 40 chunks of 1 KiB and W = 32. Chunk c takes chunk slot c mod 32, so chunk
  // 32 may start only once chunk 0 has left. The peer refuses chunk 0's halving step-1 send
  // once, which keeps chunk 0 open through a holdoff of 400 cycles while later chunks finish
  // and free their buffers. Chunk 32 must then wait for chunk 0's slot, and it must not send
  // anything before chunk 0's last packet from the peer is in.
  task recv_slot_busy();
    tb_comm_cfg cc;
    tb_coll coll;
    tb_packet refused;
    tb_packet resend;
    tb_packet first_of_32 = null;
    longint unsigned chunk0_in;
    longint unsigned earliest_done = 0;
    start();
    env.sb.check_packets = 1'b0;
    env.sw[0].reg_write(REG_RETRY_HOLDOFF, SLOT_HOLDOFF);
    cc = review.peer_comm(70, 8, 5);
    cc.hd_threshold = 0;
    cc.window = 32;
    env.create_comm(cc);
    peer_defaults();
    env.peer.refuse[tb_peer::step_key(2, 0)] = 1'b1;
    peer_start(cc, 40 * 1024, coll);
    env.post_member(cc, coll, 0);
    peer_finish(cc, coll, 60000);
    expect_no_duplicate(cc.comm);

    refused = engine_packet(coll, 2, 0, 1'b0);
    resend  = engine_packet(coll, 2, 0, 1'b1);
    if (refused == null || resend == null) begin
      tb_report::fail("the halving step-1 send of chunk 0 was not refused and resent");
      return;
    end
    chunk0_in = last_arrival(0, 1);
    for (int chunk = 1; chunk < 32; chunk++) begin
      longint unsigned done = last_arrival(chunk, 1);
      if (done != 0 && (earliest_done == 0 || done < earliest_done)) earliest_done = done;
    end
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.hdr.pkt_type == PKT_DATA && tb_tests_review::same_coll(pkt.hdr, coll) &&
          int'(pkt.hdr.chunk) == 32 && first_of_32 == null)
        first_of_32 = pkt;
    end
    $display("RECV_SLOT chunk 0 refused at %0d, resent at %0d, last packet in at %0d", refused.sent_cycle,
             resend.sent_cycle, chunk0_in);
    $display("RECV_SLOT first chunk of 1 to 31 done at %0d, chunk 32 first send at %0d", earliest_done,
             first_of_32 == null ? 0 : first_of_32.sent_cycle);
    if (earliest_done == 0 || earliest_done >= chunk0_in)
      tb_report::fail("the case did not arise: no later chunk was done before chunk 0");
    else if (first_of_32 == null) tb_report::fail("chunk 32 sent nothing");
    else if (first_of_32.sent_cycle <= chunk0_in)
      tb_report::fail($sformatf("chunk 32 sent at %0d, before chunk 0 had left at %0d or later",
                                first_of_32.sent_cycle, chunk0_in));
    peer_defaults();
    erm_dpi_coll_free(coll.model);
    coll.model = null;
  endtask

  static function longint unsigned later(longint unsigned first, longint unsigned second);
    return first > second ? first : second;
  endfunction

  function longint unsigned last_arrival(int first_chunk, int chunks);
    longint unsigned last = 0;
    foreach (env.peer.released_pkt[i]) begin
      tb_packet pkt = env.peer.released_pkt[i];
      if (int'(pkt.hdr.chunk) >= first_chunk && int'(pkt.hdr.chunk) < first_chunk + chunks)
        last = later(last, pkt.delivered_cycle);
    end
    return last;
  endfunction

  // retry after the partner's data

  task retry_order();
    start();
    env.sb.check_packets = 1'b0;
    retry_order_case(80, 4, 0);
    retry_order_case(81, 8, 5);
  endtask

  // The partner of an early step-0 send sends its own chunk before it posts, and refuses ours
  // with a retry that comes after its data. By then our step-0 receive has been combined and
  // the chunk's later steps are posted, and the engine must answer with a resend read again
  // from host memory.
  task retry_order_case(int comm, int nranks, int rank);
    tb_comm_cfg cc = review.peer_comm(comm, nranks, rank);
    tb_coll coll;
    tb_packet data_in;
    tb_packet retry_in;
    int chunks = 2;
    cc.hd_threshold = 0;
    cc.window = 2;
    env.create_comm(cc);
    peer_defaults();
    env.peer.early_step[1] = 1'b1;
    env.peer.retry_delay = 300;
    for (int chunk = 0; chunk < chunks; chunk++)
      env.peer.refuse[tb_peer::step_key(1, chunk)] = 1'b1;
    peer_start(cc, chunks * 1024, coll);
    env.post_member(cc, coll, 0);
    peer_finish(cc, coll, 100000);
    begin
      int unsigned received, stale;
      review.count(0, comm, CNT_RETRY_RCVD, received);
      review.count(0, comm, CNT_STALE_DROP, stale);
      $display("RETRY_ORDER p=%0d: RETRY_RCVD %0d, STALE_DROP %0d", nranks, received, stale);
    end
    for (int chunk = 0; chunk < chunks; chunk++) begin
      data_in = peer_released(1, chunk);
      retry_in = peer_retry(1, chunk);
      if (data_in == null || retry_in == null || retry_in.delivered_cycle == 0) begin
        tb_report::fail($sformatf("p=%0d: no retry for step 0 chunk %0d", nranks, chunk));
        continue;
      end
      $display("RETRY_ORDER p=%0d chunk %0d: partner data in at %0d, retry in at %0d", nranks,
               chunk, data_in.delivered_cycle, retry_in.delivered_cycle);
      if (data_in.delivered_cycle > retry_in.delivered_cycle)
        tb_report::fail($sformatf("p=%0d chunk %0d: the retry came before the partner's data",
                                  nranks, chunk));
      if (engine_packet(coll, 1, chunk, 1'b1) == null)
        tb_report::fail($sformatf("p=%0d: step 0 chunk %0d was not resent", nranks, chunk));
    end
    peer_defaults();
    erm_dpi_coll_free(coll.model);
    coll.model = null;
  endtask
endclass
