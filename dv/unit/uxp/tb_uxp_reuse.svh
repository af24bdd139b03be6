// A slot admitted again with the same key, header-only pool entries, retries for an invalid communicator

localparam int unsigned REUSE_CTX = 48;
localparam int unsigned HEADER_CTX = 49;
localparam int unsigned NACK_CTX = 50;
localparam int unsigned OLD_RANK = 7;
localparam int unsigned ENTRY_RANK = 77;

// a post of the reused slot, with the tag of its present life
function automatic erm_post_t make_reuse_post(int pair, int rchunk, int schunk, int step,
                                              int bytes);
  erm_post_t post;
  post = make_post(REUSE_CTX, pair, rchunk, schunk, step, bytes, 1, 1);
  post.send.inc = ctx_inc[REUSE_CTX];
  post.recv.inc = ctx_inc[REUSE_CTX];
  post.send.src_rank = rank_t'(OLD_RANK);
  return post;
endfunction

// admission into the slot, which moves its tag on
task automatic admit_reuse();
  write_snap(REUSE_CTX, DT_FP32, 1'b0);
  ctx_inc[REUSE_CTX] = ctx_inc[REUSE_CTX] + 1'b1;
endtask

task automatic run_reuse();
  bit ranks_ok;
  arrival_quota = 0;
  clear_seen();

  // first life: both pairs posted, received and done
  admit_reuse();
  post_queue.push_back(make_reuse_post(0, 3, 4, 2, 256));
  post_queue.push_back(make_reuse_post(1, 5, 6, 3, 128));
  wait_idle(5);
  add_arrival(RXC_CTX_DATA, REUSE_CTX, 3, 2, 256);
  add_arrival(RXC_CTX_DATA, REUSE_CTX, 5, 3, 128);
  wait_idle();
  check(count_done(REUSE_CTX, 0) == 1 && count_done(REUSE_CTX, 1) == 1, "reuse: first life done");
  clear_seen();

  // Second life with the same key, after a remap that gave the engine another rank. Data ahead
  // of the posts is unexpected: the same step, an older step of a slot the last life used, and
  // a slot it never used. Each is refused with the rank of the active entry.
  admit_reuse();
  arrival_rank = ENTRY_RANK;
  add_arrival(RXC_CTX_DATA, REUSE_CTX, 3, 2, 256);
  add_arrival(RXC_CTX_DATA, REUSE_CTX, 5, 1, 128);
  add_arrival(RXC_CTX_DATA, REUSE_CTX, 9, 1, 128);
  wait_idle();
  arrival_rank = -1;
  check(count_cnt(CNT_DUPLICATE) == 0, "reuse: no duplicate from the last life's entries");
  check(retries_seen.size() == 3 && count_cnt(CNT_RETRY_SENT) == 3,
        "reuse: data ahead of the posts refused");
  ranks_ok = 1'b1;
  foreach (retries_seen[i]) ranks_ok &= (retries_seen[i].pkt.hdr.src_rank == rank_t'(ENTRY_RANK));
  check(ranks_ok, "reuse: retries carry the rank of the active entry");

  // the posts, then the partner's resends
  post_queue.push_back(make_reuse_post(0, 3, 4, 2, 256));
  post_queue.push_back(make_reuse_post(1, 5, 6, 1, 128));
  post_queue.push_back(make_reuse_post(2, 9, 10, 1, 128));
  wait_idle(5);
  add_arrival(RXC_CTX_DATA, REUSE_CTX, 3, 2, 256);
  add_arrival(RXC_CTX_DATA, REUSE_CTX, 5, 1, 128);
  add_arrival(RXC_CTX_DATA, REUSE_CTX, 9, 1, 128);
  wait_idle();
  check(count_cnt(CNT_DUPLICATE) == 0 && count_announce(REUSE_CTX, 0) == 1 && count_announce(
        REUSE_CTX, 1) == 1 && count_announce(REUSE_CTX, 2) == 1, "reuse: resends combined once");
  check(count_done(REUSE_CTX, 0) == 1 && count_done(REUSE_CTX, 1) == 1 && count_done(REUSE_CTX, 2
        ) == 1, "reuse: second life done");
  clear_seen();

  // A remap during the collective: refused data carries the active entry's rank, not the rank
  // that the context's posts carry.
  arrival_rank = ENTRY_RANK;
  add_arrival(RXC_CTX_DATA, REUSE_CTX, 12, 1, 128);
  wait_idle();
  arrival_rank = -1;
  check(retries_seen.size() == 1 && retries_seen[0].pkt.hdr.src_rank == rank_t'(ENTRY_RANK),
        "reuse: a retry in a posting context carries the rank of the active entry");
  clear_seen();
endtask

task automatic run_header_blocks();
  clear_seen();

  // Every stored packet takes a block, header-only ones included, so a quota of one stores one.
  arrival_quota = 1;
  for (int i = 0; i < 3; i++) add_arrival(RXC_UNEXPECTED, HEADER_CTX, 10 + i, 2, 0);
  wait_idle();
  check(count_cnt(CNT_POOL_ADMIT) == 1 && count_cnt(CNT_POOL_FULL
        ) == 2 && retries_seen.size() == 2 && retries_seen[0].pkt.hdr.chunk == 11,
        "header-only: one stored within a quota of one block");
  check(uxp_regs_free_blocks == QUOTA_W'(POOL_BLOCKS - 1), "header-only: the entry takes a block");

  // the post takes the entry and its block comes back
  post_queue.push_back(make_post(HEADER_CTX, 0, 10, 11, 2, 0, 1, 1));
  wait_idle();
  check(count_done(HEADER_CTX, 0) == 1 && count_announce(HEADER_CTX, 0) == 0,
        "header-only: claimed without a combine");
  check(uxp_regs_free_blocks == QUOTA_W'(POOL_BLOCKS), "header-only: block back after the claim");
  clear_seen();

  // a header-only packet and 1,000 bytes fill a quota of two
  arrival_quota = 2;
  add_arrival(RXC_UNEXPECTED, HEADER_CTX, 20, 2, 0);
  add_arrival(RXC_UNEXPECTED, HEADER_CTX, 21, 2, 1000);
  add_arrival(RXC_UNEXPECTED, HEADER_CTX, 22, 2, 0);
  wait_idle();
  check(count_cnt(CNT_POOL_ADMIT
        ) == 2 && retries_seen.size() == 1 && retries_seen[0].pkt.hdr.chunk == 22,
        "header-only: counted in the quota with payloads");
  check(uxp_regs_free_blocks == QUOTA_W'(POOL_BLOCKS - 2), "header-only: two blocks taken");
  comm_all_destroy_valid <= 1'b1;
  comm_all_destroy_comm  <= comm_id_t'(HEADER_CTX + 3);
  @(posedge clk);
  comm_all_destroy_valid <= 1'b0;
  repeat (10) @(posedge clk);
  check(u_dut.u_pool.valid_q == '0 && uxp_regs_free_blocks == QUOTA_W'(POOL_BLOCKS),
        "header-only: destroy gives the blocks back");
  arrival_quota = 0;
  clear_seen();
endtask

task automatic run_invalid_comm();
  clear_seen();

  // data for an invalid communicator is answered, and counted only by the receive parser
  for (int i = 0; i < 3; i++) add_arrival(RXC_NACK_ONLY, NACK_CTX, 4 + i, 2, 1024);
  wait_idle();
  check(retries_seen.size() == 3, "invalid communicator: every data packet answered");
  check(cnt_seen.size() == 0, "invalid communicator: no counter event");
  clear_seen();
endtask
