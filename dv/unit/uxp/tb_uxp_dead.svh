// Dead posts leave at once with the send queue full and change nothing, before and after the kill,
// an abort swept across a post's first cycles, and dead posts that meet pool entries

localparam int unsigned DEAD_CTX = 54;
localparam int unsigned LIVE_CTX = 55;
localparam int unsigned SWEEP_CTX = 56;
localparam int unsigned POOL_DEAD_CTX = 57;
localparam int unsigned DEAD_TAKE_CYCLES = 3;

function automatic bit ctx_tables_clear(int ctx);
  for (int p = 0; p < N_PAIRS; p++) begin
    if (u_dut.u_match.recv_valid_q[ctx*N_PAIRS+p] || u_dut.u_match.send_valid_q[ctx*N_PAIRS+p] ||
        u_dut.pair_active[ctx*N_PAIRS+p])
      return 1'b0;
  end
  return 1'b1;
endfunction

function automatic int count_ctx_sends(int ctx);
  int count;
  count = 0;
  foreach (sends_seen[s]) if (sends_seen[s].send.ctx == ctx) count++;
  return count;
endfunction

// Pushes one post and returns the cycles from its offer at the port to its acceptance.
task automatic post_timed(erm_post_t post, output int unsigned took);
  int unsigned offered;
  post_queue.push_back(post);
  @(posedge clk);
  offered = cycle;
  while (post_queue.size() != 0 && cycle < offered + 200) @(posedge clk);
  took = cycle - offered;
endtask

task automatic run_dead_posts();
  int unsigned took;
  int unsigned killed_at;
  clear_seen();

  // four live sends fill the send queue while the packet builder takes nothing
  tx_ready_percent = 0;
  @(posedge clk);
  for (int p = 0; p < 4; p++) begin
    post_queue.push_back(make_post(LIVE_CTX, p, 0, 70 + p, 2, 128, 0, 1));
  end
  wait_idle(10);
  check(u_dut.u_match.u_release.local_fill == 4, "dead posts: send queue full");

  // A post picked before its context's abort, and the same after the context's completion has
  // cleared the key, are taken with the queue full.
  ctx_aborting[DEAD_CTX] = 1'b1;
  ctx_inc[DEAD_CTX] = 8'd10;
  post_timed(make_post(DEAD_CTX, 0, 4, 5, 2, 256, 1, 1), took);
  $display("uxp dead post: taken %0d cycles after its offer with the send queue full", took);
  check(took <= DEAD_TAKE_CYCLES, $sformatf(
        "dead posts: aborting post taken %0d cycles after its offer with the queue full", took));
  ctx_gone[DEAD_CTX] = 1'b1;
  post_timed(make_post(DEAD_CTX, 1, 6, 7, 2, 128, 1, 1), took);
  check(took <= DEAD_TAKE_CYCLES, $sformatf(
        "dead posts: post after the completion taken %0d cycles after its offer", took));
  check(u_dut.u_match.u_release.local_fill == 4, "dead posts: nothing added to the send queue");

  // a live post still waits for room
  post_queue.push_back(make_post(LIVE_CTX, 4, 0, 74, 2, 128, 0, 1));
  repeat (20) @(posedge clk);
  check(post_queue.size() == 1, "dead posts: live post waits for send-queue room");

  // the live sends go, the dead ones never
  tx_ready_percent = 100;
  wait_idle(40);
  check(count_ctx_sends(LIVE_CTX) == 5 && count_ctx_sends(DEAD_CTX) == 0,
        "dead posts: only the live sends released");
  check(count_done(LIVE_CTX, 4) == 1, "dead posts: live pairs done");
  check(ctx_tables_clear(DEAD_CTX), "dead posts: no table entry or pair for the dead posts");

  // A dead post with room wins stage 0 in its first cycle and is dropped at stage 1.
  post_timed(make_post(DEAD_CTX, 2, 8, 9, 2, 128, 1, 1), took);
  repeat (10) @(posedge clk);
  check(count_ctx_sends(DEAD_CTX) == 0 && ctx_tables_clear(DEAD_CTX),
        "dead posts: dead post through stage 0 leaves nothing");

  // a retry for the dead post's send finds no entry
  add_arrival(RXC_RETRY, DEAD_CTX, 9, 2, 0);
  wait_idle(HOLDOFF + 20);
  check(count_ctx_sends(DEAD_CTX) == 0, "dead posts: retry for a dead send not answered");

  // the kill goes ahead, and a post that comes after it is dropped too
  seq_uxp_kill_valid <= 1'b1;
  seq_uxp_kill_ctx   <= ctx_id_t'(DEAD_CTX);
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b0;
  killed_at = cycle;
  while (killed_seen.size() == 0 && cycle < killed_at + 200) @(posedge clk);
  check(killed_seen.size() == 1 && killed_seen[0] == DEAD_CTX, "dead posts: context killed");
  post_timed(make_post(DEAD_CTX, 3, 10, 11, 2, 128, 1, 1), took);
  repeat (20) @(posedge clk);
  check(took <= DEAD_TAKE_CYCLES, "dead posts: post after the kill taken at once");
  check(count_ctx_sends(DEAD_CTX) == 0 && ctx_tables_clear(DEAD_CTX),
        "dead posts: post after the kill dropped");
  check(count_done(DEAD_CTX, 3) == 0, "dead posts: no pair done after the kill");

  ctx_aborting[DEAD_CTX] = 1'b0;
  ctx_gone[DEAD_CTX] = 1'b0;
  ctx_inc[DEAD_CTX] = 8'd9;
  clear_seen();

  run_abort_sweep();
  run_dead_pool_posts();
endtask

// The key turns from two cycles before a post's first cycle at the port to four after it, and the
// kill follows three cycles behind, as the sequencer sends it. A post taken before the key turns
// commits live and the kill clears it. A later one is dropped.
task automatic run_abort_sweep();
  erm_post_t post;
  int        live_rounds;
  int        dead_rounds;
  int        sends_before;
  int        waited;
  live_rounds = 0;
  dead_rounds = 0;
  for (int d = -2; d <= 4; d++) begin
    // a new life of the slot
    ctx_aborting[SWEEP_CTX] = 1'b0;
    ctx_inc[SWEEP_CTX] = ctx_inc[SWEEP_CTX] + 1'b1;
    post = make_post(SWEEP_CTX, 0, 20, 21, 2, 128, 1, 1);
    post.send.inc = ctx_inc[SWEEP_CTX];
    post.recv.inc = ctx_inc[SWEEP_CTX];
    sends_before = count_ctx_sends(SWEEP_CTX);
    killed_seen.delete();
    for (int k = 0; k < 12; k++) begin
      if (k == 2) post_queue.push_back(post);
      if (k == 2 + d) begin
        ctx_aborting[SWEEP_CTX] = 1'b1;
        ctx_inc[SWEEP_CTX] = ctx_inc[SWEEP_CTX] + 1'b1;
      end
      seq_uxp_kill_valid <= (k == 5 + d);
      seq_uxp_kill_ctx   <= ctx_id_t'(SWEEP_CTX);
      @(posedge clk);
    end
    seq_uxp_kill_valid <= 1'b0;
    waited = 0;
    while (killed_seen.size() == 0 && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    check(killed_seen.size() == 1 && post_queue.size() == 0, $sformatf(
          "abort sweep %0d: post taken and context killed", d));
    check(ctx_tables_clear(SWEEP_CTX), $sformatf("abort sweep %0d: nothing left after the kill", d
          ));
    if (count_ctx_sends(SWEEP_CTX) != sends_before) live_rounds++;
    else dead_rounds++;
  end
  $display("uxp abort sweep: post taken live in %0d rounds and dropped in %0d", live_rounds,
           dead_rounds);
  check(live_rounds > 0 && dead_rounds > 0, "abort sweep: both outcomes seen");
  ctx_aborting[SWEEP_CTX] = 1'b0;
  ctx_inc[SWEEP_CTX] = 8'd9;
  clear_seen();
endtask

// Dead posts that win stage 0 find a pooled arrival of their key, one matching and one that
// contradicts it. Neither claims, releases or aborts, and the kill frees both entries once.
task automatic run_dead_pool_posts();
  int unsigned quota_before;
  int          waited;
  quota_before  = arrival_quota;
  arrival_quota = 16;
  clear_seen();
  add_arrival(RXC_CTX_DATA, POOL_DEAD_CTX, 30, 2, 256);
  add_arrival(RXC_CTX_DATA, POOL_DEAD_CTX, 31, 2, 256, DT_INT32);
  wait_idle();
  check(count_cnt(CNT_POOL_ADMIT) == 2, "dead pool posts: both arrivals pooled");
  ctx_aborting[POOL_DEAD_CTX] = 1'b1;
  ctx_inc[POOL_DEAD_CTX] = 8'd10;
  post_queue.push_back(make_post(POOL_DEAD_CTX, 0, 30, 32, 2, 256, 1, 1));
  post_queue.push_back(make_post(POOL_DEAD_CTX, 1, 31, 33, 2, 256, 1, 1));
  repeat (3) @(posedge clk);
  seq_uxp_kill_valid <= 1'b1;
  seq_uxp_kill_ctx   <= ctx_id_t'(POOL_DEAD_CTX);
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b0;
  waited = 0;
  while (killed_seen.size() == 0 && waited < 300) begin
    @(posedge clk);
    waited++;
  end
  wait_idle(20);
  check(killed_seen.size() == 1 && post_queue.size() == 0, "dead pool posts: context killed");
  check(abort_seen.size() == 0 && count_announce(POOL_DEAD_CTX, 0) == 0 && count_announce(
        POOL_DEAD_CTX, 1) == 0, "dead pool posts: no claim, replay or abort");
  check(count_ctx_sends(POOL_DEAD_CTX) == 0 && ctx_tables_clear(POOL_DEAD_CTX),
        "dead pool posts: nothing left");
  check(uxp_regs_free_blocks == QUOTA_W'(POOL_BLOCKS) && u_dut.u_pool.valid_q == '0,
        "dead pool posts: every pool block free once");
  ctx_aborting[POOL_DEAD_CTX] = 1'b0;
  ctx_inc[POOL_DEAD_CTX] = 8'd9;
  arrival_quota = quota_before;
  clear_seen();
endtask
