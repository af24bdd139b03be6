// Retries and data whose context starts to abort or ends between the receive parser and the match

localparam int unsigned LATE_ABORT_CTX = 51;
localparam int unsigned LATE_GONE_CTX = 52;
localparam int unsigned LATE_SWEEP_CTX = 53;

function automatic int count_ctl(pkt_type_e kind);
  int count;
  count = 0;
  foreach (retries_seen[i]) if (retries_seen[i].pkt.hdr.pkt_type == kind) count++;
  return count;
endfunction

// the abort that answers data of a finished collective
function automatic erm_hdr_t late_abort_hdr(int ctx);
  erm_hdr_t hdr;
  hdr = '0;
  hdr.pkt_type = PKT_ABORT;
  hdr.comm = comm_id_t'(ctx + 3);
  hdr.gen = 8'd5;
  hdr.seq = seq_t'(ctx * 7 + seq_offset);
  hdr.reason = ST_PEER_ABORT;
  return hdr;
endfunction

// a fresh life of the slot with one pair posted, its send out and its receive waiting
task automatic late_setup(int ctx);
  erm_post_t post;
  ctx_gone[ctx] = 1'b0;
  ctx_aborting[ctx] = 1'b0;
  ctx_inc[ctx] = ctx_inc[ctx] + 1'b1;
  post = make_post(ctx, 0, 4, 5, 2, 256, 1, 1);
  post.send.inc = ctx_inc[ctx];
  post.recv.inc = ctx_inc[ctx];
  post_queue.push_back(post);
  wait_idle(10);
  clear_seen();
endtask

// the kill that follows the abort, which clears the pair
task automatic late_kill(int ctx);
  int waited;
  if (!ctx_aborting[ctx]) begin
    ctx_aborting[ctx] = 1'b1;
    ctx_inc[ctx] = ctx_inc[ctx] + 1'b1;
  end
  killed_seen.delete();
  seq_uxp_kill_valid <= 1'b1;
  seq_uxp_kill_ctx   <= ctx_id_t'(ctx);
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b0;
  waited = 0;
  while (killed_seen.size() == 0 && waited < 300) begin
    @(posedge clk);
    waited++;
  end
  wait_idle(10);
  check(killed_seen.size() == 1 && killed_seen[0] == ctx_id_t'(ctx), $sformatf(
        "late context: context %0d killed", ctx));
  ctx_gone[ctx] = 1'b0;
  ctx_aborting[ctx] = 1'b0;
  clear_seen();
endtask

task automatic run_late_context();
  erm_rx_beat_t moved;
  int rcvd;
  int stale;
  int invalid;
  int late;
  clear_seen();

  // Aborting: the retry counts RETRY_RCVD without a resend, and the data is discarded uncounted.
  late_setup(LATE_ABORT_CTX);
  ctx_aborting[LATE_ABORT_CTX] = 1'b1;
  ctx_inc[LATE_ABORT_CTX] = ctx_inc[LATE_ABORT_CTX] + 1'b1;
  add_arrival(RXC_RETRY, LATE_ABORT_CTX, 5, 2, 0);
  add_arrival(RXC_CTX_DATA, LATE_ABORT_CTX, 4, 2, 256);
  wait_idle(HOLDOFF + 20);
  rcvd = count_cnt(CNT_RETRY_RCVD);
  check(rcvd == 1 && cnt_seen.size() == 1, $sformatf(
        "late abort: %0d counter events, %0d of them RETRY_RCVD, expected 1 and 1",
        cnt_seen.size(),
        rcvd
        ));
  check(count_resends(LATE_ABORT_CTX, 0) == 0, "late abort: no resend");
  check(retries_seen.size() == 0 && cmb_seen.size() == 0 && count_done(LATE_ABORT_CTX, 0) == 0,
        "late abort: data discarded without an answer");
  late_kill(LATE_ABORT_CTX);

  // Gone: retries count STALE_DROP, or INVALID_COMM with the communicator invalid, and get no
  // resend. The slot admitted again under another key is gone too.
  late_setup(LATE_GONE_CTX);
  ctx_gone[LATE_GONE_CTX] = 1'b1;
  add_arrival(RXC_RETRY, LATE_GONE_CTX, 5, 2, 0);
  add_arrival(RXC_RETRY, LATE_GONE_CTX, 5, 2, 0, DT_FP32, 1'b0, 2, 1'b0, 1'b0);
  wait_idle(HOLDOFF + 20);
  ctx_gone[LATE_GONE_CTX] = 1'b0;
  add_arrival(RXC_RETRY, LATE_GONE_CTX, 5, 2, 0);
  moved = rx_queue.pop_back();
  moved.hdr.hdr.seq = moved.hdr.hdr.seq + 1'b1;
  rx_queue.push_back(moved);
  wait_idle(HOLDOFF + 20);
  stale   = count_cnt(CNT_STALE_DROP);
  invalid = count_cnt(CNT_INVALID_COMM);
  check(stale == 2 && invalid == 1 && cnt_seen.size() == 3, $sformatf(
        "late end: retries made %0d STALE_DROP and %0d INVALID_COMM of %0d events",
        stale,
        invalid,
        cnt_seen.size()
        ));
  check(count_resends(LATE_GONE_CTX, 0) == 0 && retries_seen.size() == 0,
        "late end: retries neither resent nor answered");
  clear_seen();

  // Gone: data of the active generation counts SEQ_DROP and is answered with an abort, of an
  // older one STALE_DROP, and with the communicator invalid the global INVALID_COMM and a retry.
  ctx_gone[LATE_GONE_CTX] = 1'b1;
  add_arrival(RXC_CTX_DATA, LATE_GONE_CTX, 4, 2, 256);
  add_arrival(RXC_CTX_DATA, LATE_GONE_CTX, 4, 2, 256, DT_FP32, 1'b0, 2, 1'b1, 1'b0);
  add_arrival(RXC_CTX_DATA, LATE_GONE_CTX, 4, 2, 256, DT_FP32, 1'b0, 2, 1'b0, 1'b0);
  wait_idle();
  late = count_cnt(CNT_SEQ_DROP);
  stale = count_cnt(CNT_STALE_DROP);
  invalid = count_cnt(CNT_INVALID_COMM);
  check(late == 1 && stale == 1 && invalid == 1 && cnt_seen.size() == 3, $sformatf(
        "late end: data made %0d SEQ_DROP, %0d STALE_DROP and %0d INVALID_COMM of %0d events",
        late,
        stale,
        invalid,
        cnt_seen.size()
        ));
  check(retries_seen.size() == 2, $sformatf(
        "late end: %0d answers to data, expected 2", retries_seen.size()));
  if (retries_seen.size() == 2) begin
    check(retries_seen[0].pkt.hdr == late_abort_hdr(LATE_GONE_CTX
          ) && retries_seen[0].pkt.handle == handle_t'(16'h200 + LATE_GONE_CTX),
          "late end: data of the active generation answered with an abort from rank 0");
    check(
        retries_seen[1].pkt.hdr.pkt_type == PKT_RETRY && retries_seen[1].pkt.hdr.chunk == 4 &&
          retries_seen[1].pkt.hdr.step == 2 && retries_seen[1].pkt.hdr.payload_bytes == 0 &&
          retries_seen[1].pkt.hdr.src_rank == 0,
        "late end: data for an invalid communicator answered with a retry");
  end
  check(cmb_seen.size() == 0 && count_done(LATE_GONE_CTX, 0) == 0, "late end: payloads discarded");
  late_kill(LATE_GONE_CTX);

  run_late_sweep(1'b0);
  run_late_sweep(1'b1);
endtask

// The key turns, aborting or gone, from three cycles before a retry and a data packet are
// offered to the match pipeline to five after, with the kill three cycles behind an abort. Each
// packet makes its one outcome whichever side of the turn it is decided on.
task automatic run_late_sweep(bit gone);
  string what;
  int    ahead_rounds;
  int    behind_rounds;
  int    waited;
  int    rcvd;
  int    stale;
  int    late;
  int    resends;
  int    combined;
  int    aborts;
  ahead_rounds = 0;
  behind_rounds = 0;
  what = gone ? "late end sweep" : "late abort sweep";
  for (int d = -3; d <= 5; d++) begin
    late_setup(LATE_SWEEP_CTX);
    killed_seen.delete();
    for (int k = 0; k < 12; k++) begin
      if (k == 3) begin
        add_arrival(RXC_RETRY, LATE_SWEEP_CTX, 5, 2, 0);
        add_arrival(RXC_CTX_DATA, LATE_SWEEP_CTX, 4, 2, 256);
      end
      if (k == 3 + d) begin
        if (gone) begin
          ctx_gone[LATE_SWEEP_CTX] = 1'b1;
        end else begin
          ctx_aborting[LATE_SWEEP_CTX] = 1'b1;
          ctx_inc[LATE_SWEEP_CTX] = ctx_inc[LATE_SWEEP_CTX] + 1'b1;
        end
      end
      seq_uxp_kill_valid <= !gone && (k == 6 + d);
      seq_uxp_kill_ctx   <= ctx_id_t'(LATE_SWEEP_CTX);
      @(posedge clk);
    end
    seq_uxp_kill_valid <= 1'b0;
    wait_idle(HOLDOFF + 20);

    rcvd = count_cnt(CNT_RETRY_RCVD);
    stale = count_cnt(CNT_STALE_DROP);
    late = count_cnt(CNT_SEQ_DROP);
    resends = count_resends(LATE_SWEEP_CTX, 0);
    combined = count_announce(LATE_SWEEP_CTX, 0);
    aborts = count_ctl(PKT_ABORT);
    check(rcvd + stale == 1 && resends <= rcvd, $sformatf(
          "%s %0d: retry made %0d RETRY_RCVD, %0d STALE_DROP and %0d resends",
          what,
          d,
          rcvd,
          stale,
          resends
          ));
    if (gone) begin
      check(combined + late == 1 && aborts == late, $sformatf(
            "%s %0d: data combined %0d times, %0d SEQ_DROP and %0d aborts",
            what,
            d,
            combined,
            late,
            aborts
            ));
    end else begin
      check(rcvd == 1, $sformatf("%s %0d: retry of an aborting context not counted", what, d));
      check(combined <= 1 && late == 0 && count_cnt(CNT_DUPLICATE) == 0 && retries_seen.size() == 0,
            $sformatf("%s %0d: data combined %0d times, counted or answered", what, d, combined));
    end
    if (gone ? rcvd != 0 : combined != 0) behind_rounds++;
    else ahead_rounds++;

    if (gone) begin
      late_kill(LATE_SWEEP_CTX);
    end else begin
      waited = 0;
      while (killed_seen.size() == 0 && waited < 300) begin
        @(posedge clk);
        waited++;
      end
      check(killed_seen.size() == 1, $sformatf("%s %0d: context killed", what, d));
      ctx_aborting[LATE_SWEEP_CTX] = 1'b0;
      clear_seen();
    end
  end
  $display("uxp %s: the key turned ahead of the decision in %0d rounds and behind it in %0d", what,
           ahead_rounds, behind_rounds);
  check(ahead_rounds > 0 && behind_rounds > 0, $sformatf("%s: both sides of the turn seen", what));
endtask
