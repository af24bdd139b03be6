// Early step-0 sends answered from host at any step, and kills that wait only for started sends

localparam int unsigned EARLY_CTX = 20;
localparam int unsigned HOLD_CTX = 21;
localparam int unsigned FP8_CTX = 22;
localparam addr_t EARLY_SRC = addr_t'(64'h4000_0000);

function automatic erm_post_t make_early_post(int ctx, int chunk, int bytes);
  erm_post_t post;
  post = make_post(ctx, chunk % N_PAIRS, 0, chunk, 1, bytes, 0, 1);
  post.send.early = 1'b1;
  post.send.src = SRC_HOST;
  post.send.src_addr = addr_t'(64'h7000_0000 + chunk * 'h1000);
  return post;
endfunction

function automatic int count_sends(int ctx, int chunk, bit resend);
  int count;
  count = 0;
  foreach (sends_seen[s]) begin
    if (sends_seen[s].send.ctx == ctx && sends_seen[s].send.chunk == chunk &&
        sends_seen[s].send.resend == resend)
      count++;
  end
  return count;
endfunction

// the context copy at admission: 2 KiB chunks, the upper half given up, chunks below 64 HD
task automatic write_snap(int ctx, dtype_e dtype, bit give_upper);
  @(posedge clk);
  seq_uxp_snap_valid <= 1'b1;
  seq_uxp_snap <= '{
      ctx: ctx_id_t'(ctx),
      early_sends: 1'b1,
      give_upper: give_upper,
      hd_chunks: chunk_t'(64),
      chunk_code: CHUNK_2K,
      src_addr: EARLY_SRC,
      dtype: dtype,
      op: OP_SUM,
      ftz: 1'b0,
      narrow: 1'b1,
      src_rank: rank_t'(ctx + 100)
  };
  @(posedge clk);
  seq_uxp_snap_valid <= 1'b0;
endtask

task automatic run_early();
  int index;
  int killed_at;
  erm_post_t post;
  clear_seen();
  write_snap(EARLY_CTX, DT_FP32, 1'b1);

  // the early send leaves at once and opens no pair
  post_queue.push_back(make_early_post(EARLY_CTX, 35, 1024));
  wait_idle(20);
  check(count_sends(EARLY_CTX, 35, 0) == 1, "early: send released");
  check(pair_done_seen.size() == 0, "early: no pair done for the early send");

  // a retry becomes one resend of the given-up half, read again from host memory
  add_arrival(RXC_RETRY, EARLY_CTX, 35, 1, 0);
  wait_idle(HOLDOFF + 20);
  index = find_send(EARLY_CTX, 3, 1);
  check(index >= 0, "early: retry answered");
  if (index >= 0) begin
    check(
        sends_seen[index].send.src == SRC_HOST && sends_seen[index].send.early &&
          sends_seen[index].send.src_addr == EARLY_SRC + 35 * 2048 + 1024 &&
          sends_seen[index].send.bytes == 1024 && sends_seen[index].send.step == 1 &&
          sends_seen[index].send.handle == 16'h200 + EARLY_CTX &&
          sends_seen[index].send.host_dtype == DT_FP32 && !sends_seen[index].send.narrow,
        "early: resend of the upper half from the source, on the retry's connection");
    check(sends_seen[index].cycle >= header_accept_cycle[0] + HOLDOFF,
          "early: resend not before the holdoff");
  end
  check(pair_done_seen.size() == 0, "early: the resend reports no pair");

  // The chunk moves on: the step-0 receive, then step 2 with a scratch send. A retry for the
  // early send still reads from host, and the step-2 pair waits for its own send.
  post = make_post(EARLY_CTX, 3, 35, 35, 1, 1024, 1, 0);
  post_queue.push_back(post);
  wait_idle(5);
  add_arrival(RXC_CTX_DATA, EARLY_CTX, 35, 1, 1024);
  wait_idle();
  check(count_done(EARLY_CTX, 3) == 1, "early: step-0 pair done on its receive alone");
  tx_done_delay = 150;
  post_queue.push_back(make_post(EARLY_CTX, 3, 35, 35, 2, 512, 1, 1));
  wait_idle(20);
  add_arrival(RXC_RETRY, EARLY_CTX, 35, 1, 0);
  wait_idle(HOLDOFF + 20);
  check(count_sends(EARLY_CTX, 35, 1) == 2, "early: retry at a later step answered");
  index = find_send(EARLY_CTX, 3, 1);
  check(
      index >= 0 && sends_seen[index].send.src == SRC_HOST && sends_seen[index].send.step == 1 &&
          sends_seen[index].send.src_addr == EARLY_SRC + 35 * 2048 + 1024,
      "early: later-step refetch reads the source, not the send table");
  add_arrival(RXC_CTX_DATA, EARLY_CTX, 35, 2, 512);
  wait_idle(20);
  check(count_done(EARLY_CTX, 3) == 1, "early: step-2 pair waits while a refetch is out");
  while (send_done_pending.size() != 0) @(posedge clk);
  repeat (10) @(posedge clk);
  check(count_done(EARLY_CTX, 3) == 2, "early: step-2 pair done after both sends");
  tx_done_delay = 6;

  // a retry for the chunk's step 2 is a pair resend from the send table, and is not answered
  // once the pair is done
  add_arrival(RXC_RETRY, EARLY_CTX, 35, 2, 0);
  wait_idle(HOLDOFF + 20);
  check(count_sends(EARLY_CTX, 35, 1) == 2, "early: retry for a closed pair dropped");

  // a retry for an early send of an aborting context is not answered
  ctx_aborting[EARLY_CTX] = 1'b1;
  add_arrival(RXC_RETRY, EARLY_CTX, 35, 1, 0);
  wait_idle(HOLDOFF + 20);
  check(count_sends(EARLY_CTX, 35, 1) == 2, "early: no resend while aborting");
  ctx_aborting[EARLY_CTX] = 1'b0;
  clear_seen();

  // The next chunk of the slot takes it. A trailing recursive-doubling chunk (67, past the 64 HD
  // chunks) posts step 1 with a send, and its retry is a pair resend, not a refetch.
  post_queue.push_back(make_post(EARLY_CTX, 3, 67, 67, 1, 640, 1, 1));
  wait_idle(20);
  add_arrival(RXC_RETRY, EARLY_CTX, 35, 1, 0);
  add_arrival(RXC_RETRY, EARLY_CTX, 67, 1, 0);
  wait_idle(HOLDOFF + 20);
  check(count_sends(EARLY_CTX, 35, 1) == 0, "early: bit cleared by the next chunk of the slot");
  index = find_send(EARLY_CTX, 3, 1);
  check(
      index >= 0 && sends_seen[index].send.chunk == 67 && !sends_seen[index].send.early &&
          sends_seen[index].send.src == SRC_SCRATCH && sends_seen[index].send.bytes == 640,
      "early: recursive-doubling step 1 resent from its pair");
  add_arrival(RXC_CTX_DATA, EARLY_CTX, 67, 1, 640);
  wait_idle(20);
  check(count_done(EARLY_CTX, 3) == 1, "early: recursive-doubling pair done");
  clear_seen();

  // Admission clears the slot bits of the context, and a kill clears them too.
  post_queue.push_back(make_early_post(EARLY_CTX, 36, 1024));
  wait_idle(20);
  write_snap(EARLY_CTX, DT_FP32, 1'b1);
  add_arrival(RXC_RETRY, EARLY_CTX, 36, 1, 0);
  wait_idle(HOLDOFF + 20);
  check(count_sends(EARLY_CTX, 36, 1) == 0, "early: bits cleared at admission");
  post_queue.push_back(make_early_post(EARLY_CTX, 37, 1024));
  wait_idle(20);
  ctx_aborting[EARLY_CTX] = 1'b1;
  seq_uxp_kill_valid <= 1'b1;
  seq_uxp_kill_ctx   <= ctx_id_t'(EARLY_CTX);
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b0;
  wait_idle(100);
  check(killed_seen.size() == 1, "early: kill reported");
  ctx_aborting[EARLY_CTX] = 1'b0;
  ctx_inc[EARLY_CTX] = 8'd9;
  add_arrival(RXC_RETRY, EARLY_CTX, 37, 1, 0);
  wait_idle(HOLDOFF + 20);
  check(count_sends(EARLY_CTX, 37, 1) == 0, "early: bits cleared by the kill");
  clear_seen();

  // FP8 source: offsets and bytes read are a quarter of the wire ones, the packet is FP32
  write_snap(FP8_CTX, DT_FP8_E4M3, 1'b0);
  post_queue.push_back(make_early_post(FP8_CTX, 5, 1024));
  wait_idle(20);
  add_arrival(RXC_RETRY, FP8_CTX, 5, 1, 0);
  wait_idle(HOLDOFF + 20);
  index = find_send(FP8_CTX, 5, 1);
  check(
      index >= 0 && sends_seen[index].send.src_addr == EARLY_SRC + 5 * 2048 / 4 &&
          sends_seen[index].send.bytes == 1024 && sends_seen[index].send.host_dtype == DT_FP8_E4M3 &&
          sends_seen[index].send.dtype == DT_FP8_E4M3 && sends_seen[index].send.narrow,
      "early: FP8 refetch of the lower half");
  clear_seen();

  // A resend waiting out the holdoff neither holds the kill nor leaves after it.
  regs_all_ctl.retry_holdoff = 16'(2000);
  post_queue.push_back(make_post(HOLD_CTX, 1, 40, 41, 2, 128, 1, 1));
  wait_idle(20);
  add_arrival(RXC_RETRY, HOLD_CTX, 41, 2, 0);
  wait_idle(5);
  check(u_dut.u_match.holdoff_fill == 1, "holdoff kill: resend waits");
  ctx_aborting[HOLD_CTX] = 1'b1;
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b1;
  seq_uxp_kill_ctx   <= ctx_id_t'(HOLD_CTX);
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b0;
  killed_at = cycle;
  while (killed_seen.size() == 0 && cycle < killed_at + 500) @(posedge clk);
  check(killed_seen.size() == 1 && killed_seen[0] == HOLD_CTX,
        "holdoff kill: killed without waiting out the holdoff");
  check(u_dut.u_match.holdoff_fill == 0, "holdoff kill: dead resend popped");
  repeat (50) @(posedge clk);
  check(find_send(HOLD_CTX, 1, 1) < 0, "holdoff kill: no resend after the kill");
  ctx_aborting[HOLD_CTX] = 1'b0;
  regs_all_ctl.retry_holdoff = 16'(HOLDOFF);

  // a started send holds the kill until it has left
  tx_done_delay = 300;
  post_queue.push_back(make_post(HOLD_CTX, 2, 42, 43, 2, 128, 1, 1));
  wait_idle(5);
  killed_seen.delete();
  seq_uxp_kill_valid <= 1'b1;
  seq_uxp_kill_ctx   <= ctx_id_t'(HOLD_CTX);
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b0;
  repeat (100) @(posedge clk);
  check(killed_seen.size() == 0, "busy kill: waits for the started send");
  while (send_done_pending.size() != 0) @(posedge clk);
  repeat (20) @(posedge clk);
  check(killed_seen.size() == 1 && killed_seen[0] == HOLD_CTX, "busy kill: killed after the send");
  tx_done_delay = 6;
  clear_seen();
endtask
