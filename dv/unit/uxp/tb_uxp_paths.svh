// Release paths and the early-send room, and the kill registered on its way in

localparam int unsigned PATH_CTX = 40;
localparam int unsigned KILL_CTX = 41;
localparam int unsigned KILL_PAIR_CTX = 42;

function automatic erm_post_t make_host_post(int ctx, int chunk, bit early);
  erm_post_t post;
  post = make_post(ctx, chunk % N_PAIRS, chunk, chunk, 1, 512, !early, 1);
  post.send.early = early;
  post.send.src = SRC_HOST;
  post.send.src_addr = addr_t'(64'h9000_0000 + chunk * 'h1000);
  return post;
endfunction

task automatic run_paths();
  int index;
  int unsigned last_chunk;
  bit in_order;
  clear_seen();
  write_snap(PATH_CTX, DT_FP32, 1'b0);
  check(uxp_seq_early_room, "paths: early room with the host path empty");

  // Host sends wait for a builder that takes none, and a local send released after them passes.
  host_ready_percent = 0;
  for (int c = 0; c < 3; c++) post_queue.push_back(make_host_post(PATH_CTX, c, 1'b1));
  wait_idle(10);
  check(u_dut.u_match.u_release.host_fill == 3, "paths: host sends wait for the builder");
  check(uxp_tx_ctx_queued == (N_CTX'(1) << PATH_CTX),
        "paths: waiting sends shown for their context");
  post_queue.push_back(make_post(PATH_CTX, 3, 3, 3, 1, 256, 1, 1));
  wait_idle(10);
  index = find_send(PATH_CTX, 3, 0);
  check(index >= 0 && sends_seen[index].send.src == SRC_SCRATCH,
        "paths: local send passes the waiting host sends");
  check(index >= 0 && sends_seen[index].ahead == 3,
        "paths: local send counts the three host sends released before it");

  // The early room goes as the host path fills, counting the early posts that may be on their way.
  for (int c = 4; c < 10; c++) post_queue.push_back(make_host_post(PATH_CTX, c, 1'b1));
  wait_idle(10);
  check(u_dut.u_match.u_release.host_fill == 9, "paths: nine host sends queued");
  check(!uxp_seq_early_room, "paths: no early room with seven places left");

  // A non-early host send waits at the port once the host path is full, and a local send
  // that has no host send ahead of it at the port still goes.
  for (int c = 10; c < 17; c++) post_queue.push_back(make_host_post(PATH_CTX, c, 1'b0));
  repeat (30) @(posedge clk);
  check(u_dut.u_match.u_release.host_fill == 16 && post_queue.size() == 0, "paths: host path full");
  post_queue.push_back(make_post(PATH_CTX, 20, 20, 20, 1, 128, 1, 1));
  repeat (10) @(posedge clk);
  check(post_queue.size() == 0 && find_send(PATH_CTX, 20, 0) >= 0,
        "paths: local post taken with the host path full");

  // A refetch waiting for host room holds back no local resend that is due after it. The
  // refetch answers the FP8 context's early send of chunk 5, which has left long ago.
  add_arrival(RXC_RETRY, FP8_CTX, 5, 1, 0);
  add_arrival(RXC_RETRY, PATH_CTX, 20, 1, 0);
  wait_idle(HOLDOFF + 20);
  check(find_send(PATH_CTX, 20, 1) >= 0 && u_dut.u_match.holdoff_host_fill == 1,
        "paths: local resend passes a refetch that waits for host room");
  check(!uxp_seq_early_room, "paths: no early room with a refetch waiting");
  post_queue.push_back(make_host_post(PATH_CTX, 17, 1'b0));
  repeat (20) @(posedge clk);
  check(post_queue.size() == 1, "paths: host send waits for host room at the port");

  // the builder takes host sends again, in release order, and the room comes back
  host_ready_percent = 100;
  wait_idle(40);
  in_order   = 1'b1;
  last_chunk = 0;
  foreach (sends_seen[s]) begin
    if (sends_seen[s].send.src == SRC_HOST && !sends_seen[s].send.resend) begin
      if (sends_seen[s].send.chunk < last_chunk) in_order = 1'b0;
      last_chunk = sends_seen[s].send.chunk;
    end
  end
  check(in_order && count_ctx_sends(PATH_CTX) == 20, "paths: host sends leave in release order");
  check(count_sends(FP8_CTX, 5, 1) == 1, "paths: the waiting refetch left");
  write_snap(FP8_CTX, DT_FP8_E4M3, 1'b0);
  check(uxp_seq_early_room, "paths: early room back with the host path empty");
  check(uxp_tx_ctx_queued == '0, "paths: no send shown waiting");

  // A local send queued behind a stalled builder keeps its count of host sends ahead, and each
  // host start takes one off while it waits.
  host_ready_percent  = 0;
  local_ready_percent = 0;
  post_queue.push_back(make_host_post(PATH_CTX, 21, 1'b0));
  post_queue.push_back(make_host_post(PATH_CTX, 22, 1'b0));
  post_queue.push_back(make_post(PATH_CTX, 23, 23, 23, 1, 128, 1, 1));
  wait_idle(10);
  local_ready_percent = 100;
  wait_idle(10);
  index = find_send(PATH_CTX, 23, 0);
  check(index >= 0 && sends_seen[index].ahead == 2,
        "paths: queued local send counts the two host sends ahead");
  local_ready_percent = 0;
  post_queue.push_back(make_post(PATH_CTX, 24, 24, 24, 1, 128, 1, 1));
  wait_idle(10);
  host_ready_percent = 100;
  wait_idle(10);
  host_ready_percent = 0;
  post_queue.push_back(make_host_post(PATH_CTX, 25, 1'b0));
  wait_idle(10);
  local_ready_percent = 100;
  wait_idle(10);
  index = find_send(PATH_CTX, 24, 0);
  check(index >= 0 && sends_seen[index].ahead == 0,
        "paths: host starts counted off a waiting local send, later host sends not counted");
  host_ready_percent = 100;
  wait_idle(10);
  check(pair_done_seen.size() == 0, "paths: early sends report no pair");
  ctx_aborting[PATH_CTX] = 1'b1;
  seq_uxp_kill_valid <= 1'b1;
  seq_uxp_kill_ctx   <= ctx_id_t'(PATH_CTX);
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b0;
  wait_idle(100);
  ctx_aborting[PATH_CTX] = 1'b0;
  clear_seen();
endtask

task automatic run_kill_register();
  // A live post in stage 1 as the kill arrives commits nothing, though the kill is registered.
  tx_done_delay = 6;
  post_queue.push_back(make_post(KILL_CTX, 5, 5, 5, 2, 256, 1, 1));
  while (u_dut.u_match.op_m0 != 2'd2) @(posedge clk);
  seq_uxp_kill_valid <= 1'b1;
  seq_uxp_kill_ctx   <= ctx_id_t'(KILL_CTX);
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b0;
  check(u_dut.u_match.op_m1 == 2'd2 && u_dut.u_match.killed_m1,
        "kill register: post in stage 1 killed in the kill's arrival cycle");
  ctx_aborting[KILL_CTX] = 1'b1;
  wait_idle(100);
  check(find_send(KILL_CTX, 5, 0) < 0, "kill register: no send released");
  check(count_done(KILL_CTX, 5) == 0 && ctx_tables_clear(KILL_CTX),
        "kill register: no pair and no table entry");
  check(killed_seen.size() == 1 && killed_seen[0] == KILL_CTX, "kill register: killed reported");
  ctx_aborting[KILL_CTX] = 1'b0;
  clear_seen();

  // kills of two contexts in neighbouring cycles are each answered once
  post_queue.push_back(make_post(KILL_CTX, 6, 6, 6, 2, 256, 1, 0));
  post_queue.push_back(make_post(KILL_PAIR_CTX, 6, 6, 6, 2, 256, 1, 0));
  wait_idle(10);
  ctx_aborting[KILL_CTX] = 1'b1;
  ctx_aborting[KILL_PAIR_CTX] = 1'b1;
  seq_uxp_kill_valid <= 1'b1;
  seq_uxp_kill_ctx   <= ctx_id_t'(KILL_PAIR_CTX);
  @(posedge clk);
  seq_uxp_kill_ctx <= ctx_id_t'(KILL_CTX);
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b0;
  wait_idle(100);
  check(killed_seen.size() == 2 && killed_seen[0] != killed_seen[1],
        "kill register: both kills answered once");
  check(ctx_tables_clear(KILL_CTX) && ctx_tables_clear(KILL_PAIR_CTX),
        "kill register: both contexts cleared");
  ctx_aborting[KILL_CTX] = 1'b0;
  ctx_aborting[KILL_PAIR_CTX] = 1'b0;
  clear_seen();
endtask
