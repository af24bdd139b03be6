// Pool cases: admission, replay, a post during the write, neighbours, quota, duplicates, destroy, kill

task automatic run_pool();
  int index;
  int users_before;
  arrival_quota = 8;
  clear_seen();

  // arrival first, pooled, then replayed by the post
  add_arrival(RXC_CTX_DATA, 30, 3, 2, 300);
  wait_idle();
  check(retries_seen.size() == 0 && count_cnt(CNT_POOL_ADMIT) == 1, "pool: arrival admitted");
  check(cmb_seen.size() == 0, "pool: nothing combined before the post");
  post_queue.push_back(make_post(30, 1, 3, 4, 2, 300, 1, 1));
  wait_idle();
  $display("uxp latency: pool hit, post taken at %0d, announce offered at %0d (%0d cycles)",
           post_accept_cycle, announce_cycle, announce_cycle - post_accept_cycle);
  check(announce_cycle - post_accept_cycle == 2, "pool: announce two cycles after the post");
  check(count_announce(30, 1) == 1 && cmb_seen.size() == 4 && cmb_seen[3].last &&
        cmb_seen[3].keep == ~('1 << 44), "pool: replay of three lines with the tail keep");
  check(count_done(30, 1) == 1, "pool: pair done after the replay");
  check(abort_seen.size() == 0, "pool: replay aborts nothing");
  check(users_up == 1 && users_down == 1, "pool: entry counted as a generation user and freed");
  check(u_dut.u_pool.free_avail_q == 7'd64, "pool: blocks back");
  clear_seen();

  // a post that lands while the entry is still being written
  add_arrival(RXC_UNEXPECTED, 31, 5, 2, 4000);
  while (u_dut.u_pool.valid_q == '0) @(posedge clk);
  post_queue.push_back(make_post(31, 0, 5, 6, 2, 4000, 1, 1));
  wait_idle(80);
  check(count_announce(31, 0) == 1 && cmb_seen.size() == 33 && cmb_seen[32].last,
        "pool: replay chases the write");
  check(count_done(31, 0) == 1 && retries_seen.size() == 0, "pool: chased pair done");
  check(abort_seen.size() == 0, "pool: chased replay aborts nothing");
  clear_seen();

  // the same, but the packet is cut short after the replay has started; the aborted context is
  // never killed here, so it gets a context of its own that no later case posts to
  add_arrival(RXC_UNEXPECTED, 39, 5, 2, 4000, DT_FP32, 1'b1, 24);
  while (u_dut.u_pool.valid_q == '0) @(posedge clk);
  post_queue.push_back(make_post(39, 0, 5, 6, 2, 4000, 1, 1));
  wait_idle(80);
  check(count_announce(39, 0) == 1 && cmb_seen.size() > 1, "pool: cut replay started");
  check(!cmb_seen[$].last && cmb_seen.size() <= 24, "pool: cut replay stops at the break");
  check(count_done(39, 0) == 0, "pool: cut pair not done");
  check(abort_seen.size() == 1 && abort_seen[0].ctx == 39 && abort_seen[0].reason == ST_MISMATCH,
        "pool: cut replay aborts its context");
  check(u_dut.u_pool.valid_q == '0 && u_dut.u_pool.free_avail_q == 7'd64, "pool: cut entry freed");
  clear_seen();

  // a post that contradicts an entry still being written releases it, and the entry keeps the
  // blocks it takes until its last line is in
  add_arrival(RXC_UNEXPECTED, 38, 5, 2, 4000, DT_INT32);
  while (u_dut.u_pool.valid_q == '0) @(posedge clk);
  post_queue.push_back(make_post(38, 0, 5, 6, 2, 4000, 1, 1));
  while (post_queue.size() != 0) @(posedge clk);
  repeat (3) @(posedge clk);
  check(u_dut.u_pool.filling_q != '0, "pool: released entry still being written");
  wait_idle(80);
  check(abort_seen.size() == 1 && abort_seen[0].ctx == 38, "pool: mismatch during the write aborts");
  check(u_dut.u_pool.valid_q == '0 && u_dut.u_pool.block_free_q == '1 &&
        u_dut.u_pool.free_avail_q == 7'd64, "pool: released entry gives back every block");
  clear_seen();

  // neighbouring cycles with room in the pool, in both orders
  pool_neighbour_case(32, 1);
  pool_neighbour_case(33, 0);
  clear_seen();

  // quota: 2 blocks, so 1 KiB fits twice and 3 KiB never
  arrival_quota = 2;
  add_arrival(RXC_CTX_DATA, 34, 1, 2, 3000);
  add_arrival(RXC_CTX_DATA, 34, 2, 2, 1024);
  add_arrival(RXC_CTX_DATA, 34, 3, 2, 1000);
  add_arrival(RXC_CTX_DATA, 34, 4, 2, 100);
  wait_idle();
  check(count_cnt(CNT_POOL_ADMIT) == 2 && count_cnt(CNT_POOL_FULL) == 2 &&
        count_cnt(CNT_RETRY_SENT) == 2 && retries_seen.size() == 2 &&
        retries_seen[0].pkt.hdr.chunk == 1 && retries_seen[1].pkt.hdr.chunk == 4,
        "pool: quota refusals counted and answered");

  // quota 0 always refuses
  arrival_quota = 0;
  add_arrival(RXC_CTX_DATA, 34, 9, 2, 0);
  wait_idle();
  check(retries_seen.size() == 3 && count_cnt(CNT_POOL_FULL) == 3, "pool: quota 0 refuses");

  // the same key twice is a duplicate
  arrival_quota = 8;
  add_arrival(RXC_CTX_DATA, 34, 2, 2, 1024);
  wait_idle();
  check(count_cnt(CNT_DUPLICATE) == 1 && retries_seen.size() == 3, "pool: pooled key duplicate");
  clear_seen();

  // destroy frees every entry of the communicator
  users_before = users_down;
  comm_all_destroy_valid <= 1'b1;
  comm_all_destroy_comm <= comm_id_t'(34 + 3);
  @(posedge clk);
  comm_all_destroy_valid <= 1'b0;
  repeat (10) @(posedge clk);
  check(users_down == users_before + 2 && u_dut.u_pool.valid_q == '0 &&
        u_dut.u_pool.free_avail_q == 7'd64, "pool: destroy frees the communicator's entries");
  clear_seen();

  // header-only arrival pooled, then the post finds it: done without a combine
  add_arrival(RXC_UNEXPECTED, 35, 7, 3, 0);
  wait_idle();
  post_queue.push_back(make_post(35, 2, 7, 8, 3, 0, 1, 1));
  wait_idle();
  check(count_done(35, 2) == 1 && count_announce(35, 2) == 0, "pool: header-only claim");

  // a pooled arrival that contradicts the post aborts the context
  add_arrival(RXC_UNEXPECTED, 36, 7, 3, 256, DT_INT32);
  wait_idle();
  post_queue.push_back(make_post(36, 2, 7, 8, 3, 256, 1, 1));
  wait_idle();
  check(abort_seen.size() == 1 && abort_seen[0].ctx == 36 && count_announce(36, 2) == 0,
        "pool: mismatch on claim aborts");
  check(u_dut.u_pool.valid_q == '0, "pool: mismatched entry freed");
  clear_seen();

  // kill frees the context's entries and waits for them
  post_queue.push_back(make_post(37, 0, 1, 2, 3, 128, 0, 1));
  wait_idle();
  add_arrival(RXC_CTX_DATA, 37, 10, 3, 2000);
  add_arrival(RXC_CTX_DATA, 37, 11, 3, 500);
  wait_idle();
  check(u_dut.u_pool.valid_q != '0, "pool: context entries stored");
  seq_uxp_kill_valid <= 1'b1;
  seq_uxp_kill_ctx <= 6'd37;
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b0;
  wait_idle(60);
  check(killed_seen.size() == 1 && killed_seen[0] == 37 && u_dut.u_pool.valid_q == '0 &&
        u_dut.u_pool.free_avail_q == 7'd64, "pool: kill frees the context's entries");
  check(users_up == users_down, "pool: every user counted down");
  clear_seen();
endtask

task automatic pool_neighbour_case(int ctx, bit arrival_first);
  wait_idle(5);
  @(posedge clk);
  if (arrival_first) begin
    add_arrival(RXC_CTX_DATA, ctx, 15, 4, 384);
    @(posedge clk);
    post_queue.push_back(make_post(ctx, 3, 15, 16, 4, 384, 1, 1));
  end else begin
    post_queue.push_back(make_post(ctx, 3, 15, 16, 4, 384, 1, 1));
    @(posedge clk);
    add_arrival(RXC_CTX_DATA, ctx, 15, 4, 384);
  end
  wait_idle();
  if (arrival_first) begin
    check(post_issue_cycle == arrive_issue_cycle + 1, "pool neighbours: arrival a cycle ahead");
    check(count_cnt(CNT_POOL_ADMIT) == 1, "pool neighbours: arrival pooled");
  end else begin
    check(arrive_issue_cycle == post_issue_cycle + 1, "pool neighbours: post a cycle ahead");
  end
  check(retries_seen.size() == 0 && count_announce(ctx, 3) == 1 && count_done(ctx, 3) == 1,
        "pool neighbours: combined once, no retry");
  clear_seen();
endtask
