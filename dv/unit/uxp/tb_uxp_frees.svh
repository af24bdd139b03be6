// Pool frees at a commit and at the kill of a context that never posted

// an unexpected arrival with a free key
task automatic add_keyed_arrival(int comm, int gen, int seq, int chunk, int bytes);
  int first;
  first = rx_queue.size();
  add_arrival(RXC_UNEXPECTED, 0, chunk, 2, bytes);
  rx_queue[first].hdr.hdr.comm = comm_id_t'(comm);
  rx_queue[first].hdr.hdr.gen  = gen_t'(gen);
  rx_queue[first].hdr.hdr.seq  = seq_t'(seq);
endtask

function automatic int count_stale(int comm);
  int count;
  count = 0;
  foreach (cnt_seen[i]) begin
    if (cnt_seen[i].idx == CNT_STALE_DROP && cnt_seen[i].comm == comm_id_t'(comm)) count++;
  end
  return count;
endfunction

function automatic int pool_entries(int comm, int gen);
  int count;
  count = 0;
  for (int e = 0; e < POOL_BLOCKS; e++) begin
    if (u_dut.u_pool.valid_q[e] && u_dut.u_pool.key_q[e].comm == comm_id_t'(comm) &&
        u_dut.u_pool.key_q[e].gen == gen_t'(gen))
      count++;
  end
  return count;
endfunction

task automatic commit(int comm, int gen);
  model_gen[comm] = gen;
  model_gone.delete(comm);
  comm_uxp_commit_valid <= 1'b1;
  comm_uxp_commit_comm  <= comm_id_t'(comm);
  comm_uxp_commit_gen   <= gen_t'(gen);
  @(posedge clk);
  comm_uxp_commit_valid <= 1'b0;
endtask

task automatic run_frees();
  int users_before;
  arrival_quota = 16;
  clear_seen();

  // Context 40 is live on comm 43, generation 5. Its entry stays over a commit to 6, as do the
  // entries of generations 6 and 7 and of another communicator. Generation 5 entries that no
  // live context claims and the older generation 4 go.
  add_arrival(RXC_UNEXPECTED, 40, 1, 2, 128);
  add_keyed_arrival(43, 5, 999, 2, 128);
  add_keyed_arrival(43, 5, 998, 3, 1500);
  add_keyed_arrival(43, 6, 0, 4, 128);
  add_keyed_arrival(43, 7, 0, 5, 128);
  add_keyed_arrival(43, 4, 5, 6, 128);
  add_keyed_arrival(44, 5, 999, 7, 128);
  wait_idle();
  check(count_cnt(CNT_POOL_ADMIT) == 7, "commit: seven entries pooled");
  users_before = users_down;
  commit(43, 6);
  wait_idle(100);
  check(pool_entries(43, 5) == 1 && pool_entries(43, 4) == 0,
        "commit: retired entries without a live context freed");
  check(pool_entries(43, 6) == 1 && pool_entries(43, 7) == 1 && pool_entries(44, 5) == 1,
        "commit: entries of the new and later generations and other communicators kept");
  check(count_stale(43) == 3 && count_stale(44) == 0, "commit: three stale drops counted");
  check(users_down - users_before == 3, "commit: freed entries counted out of their generations");

  // an arrival of the retired generation that was classified before the commit
  add_keyed_arrival(43, 5, 997, 8, 128);
  wait_idle(100);
  check(pool_entries(43, 5) == 1 && count_stale(43) == 4, "commit: late retired arrival freed");

  // the same after a commit of another communicator, and a generation older still
  commit(50, 3);
  wait_idle(20);
  add_keyed_arrival(43, 5, 996, 9, 128);
  add_keyed_arrival(43, 2, 996, 9, 128);
  add_keyed_arrival(50, 2, 0, 9, 128);
  wait_idle(100);
  check(pool_entries(43, 5) == 1 && pool_entries(43, 2) == 0 && count_stale(43) == 6,
        "commit: late retired arrivals freed after another communicator's commit");
  check(pool_entries(50, 2) == 0 && count_stale(50) == 1,
        "commit: late retired arrival of the last committed communicator freed");

  // a live context's entry is claimed as usual after the commit
  post_queue.push_back(make_post(40, 1, 1, 1, 2, 128, 1, 0));
  wait_idle();
  check(count_announce(40, 1) == 1 && pool_entries(43, 5) == 0, "commit: kept entry replayed");
  comm_all_destroy_valid <= 1'b1;
  comm_all_destroy_comm  <= comm_id_t'(43);
  @(posedge clk);
  comm_all_destroy_comm <= comm_id_t'(44);
  @(posedge clk);
  comm_all_destroy_valid <= 1'b0;
  wait_idle();
  check(u_dut.u_pool.valid_q == '0 && u_dut.u_pool.free_avail_q == 7'd64,
        "commit: pool empty after the destroys");
  model_gone[43] = 1'b1;
  model_gone[44] = 1'b1;
  clear_seen();

  // an arrival classified before the destroy is freed without a count
  users_before = users_down;
  add_keyed_arrival(44, 5, 1000, 2, 1500);
  wait_idle(100);
  check(u_dut.u_pool.valid_q == '0 && u_dut.u_pool.free_avail_q == 7'd64,
        "destroy: late arrival freed");
  check(count_cnt(CNT_POOL_ADMIT) == 1 && count_stale(44) == 0,
        "destroy: late arrival counted only as pooled");
  check(users_down - users_before == 1, "destroy: late arrival counted out of its generation");
  clear_seen();

  // A kill frees the entries of a context that never posted.
  add_arrival(RXC_CTX_DATA, 46, 3, 1, 700);
  add_arrival(RXC_CTX_DATA, 46, 4, 1, 128);
  wait_idle();
  check(pool_entries(49, 5) == 2, "kill before a post: entries pooled");
  seq_uxp_kill_valid <= 1'b1;
  seq_uxp_kill_ctx   <= 6'd46;
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b0;
  wait_idle(60);
  check(
      killed_seen.size() == 1 && killed_seen[0] == 46 && u_dut.u_pool.valid_q == '0 &&
        u_dut.u_pool.free_avail_q == 7'd64,
      "kill before a post: entries freed");
  check(count_stale(49) == 0, "kill before a post: no stale drop counted");
  clear_seen();
endtask
