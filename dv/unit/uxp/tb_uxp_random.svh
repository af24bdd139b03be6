// Random pairs: posts and partner chunks in any order, partner resends after each retry,
// partner retries for our sends, with backpressure on every output

localparam int unsigned RANDOM_CTX_BASE = 20;
localparam int unsigned RANDOM_CTX = 8;
localparam int unsigned RANDOM_PAIRS = 40;
localparam int unsigned RANDOM_WINDOW = 6;

typedef struct {
  int unsigned due;
  int          ctx;
  int          k;
} arrival_plan_t;

typedef struct {
  int unsigned due;
  erm_post_t   post;
} post_plan_t;

function automatic bit send_seen(int ctx, int chunk);
  foreach (sends_seen[s]) begin
    if (sends_seen[s].send.ctx == ctx && sends_seen[s].send.chunk == chunk) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic run_random(int unsigned post_delay, int unsigned ready_percent);
  arrival_plan_t plans[$];
  post_plan_t post_plans[$];
  int posted[RANDOM_CTX];
  int finished[RANDOM_CTX];
  int in_flight[RANDOM_CTX];
  int retries_injected[RANDOM_CTX][RANDOM_PAIRS];
  int bytes_of[RANDOM_CTX][RANDOM_PAIRS];
  int retries_scanned;
  int done_scanned;
  int unsigned start;
  int total;
  bit all_done;

  cmb_ready_percent = ready_percent;
  tx_ready_percent = ready_percent;
  clear_seen();
  foreach (posted[c]) begin
    posted[c] = 0;
    finished[c] = 0;
    in_flight[c] = 0;
  end
  foreach (retries_injected[c, k]) retries_injected[c][k] = 0;
  retries_scanned = 0;
  done_scanned = 0;
  start = cycle;

  while (cycle < start + 60000) begin
    @(posedge clk);

    // new pairs inside the window
    for (int c = 0; c < RANDOM_CTX; c++) begin
      if (in_flight[c] < RANDOM_WINDOW && posted[c] < RANDOM_PAIRS && $urandom_range(0, 3) == 0) begin
        int k;
        int ctx;
        k = posted[c];
        ctx = RANDOM_CTX_BASE + c;
        bytes_of[c][k] = 128 * $urandom_range(0, 3);
        if ($urandom_range(0, 1) == 0) begin
          post_queue.push_back(make_post(ctx, k % N_PAIRS, k, k + 64, 1, bytes_of[c][k], 1, 1));
          plans.push_back('{cycle + $urandom_range(0, 12), c, k});
        end else begin
          plans.push_back('{cycle, c, k});
          post_plans.push_back('{cycle + $urandom_range(post_delay / 10, post_delay),
                                 make_post(ctx, k % N_PAIRS, k, k + 64, 1, bytes_of[c][k], 1, 1)});
        end
        posted[c]++;
        in_flight[c]++;
      end
    end

    // delayed posts
    for (int i = post_plans.size() - 1; i >= 0; i--) begin
      if (post_plans[i].due <= cycle) begin
        post_queue.push_back(post_plans[i].post);
        post_plans.delete(i);
      end
    end

    // partner packets that are due
    for (int i = plans.size() - 1; i >= 0; i--) begin
      if (plans[i].due <= cycle) begin
        int c;
        int k;
        int ctx;
        int bytes;
        c = plans[i].ctx;
        k = plans[i].k;
        ctx = RANDOM_CTX_BASE + c;
        bytes = bytes_of[c][k];
        if (send_seen(ctx, k + 64) && retries_injected[c][k] < 2 &&
            $urandom_range(0, 3) == 0) begin
          add_arrival(RXC_RETRY, ctx, k + 64, 1, 0);
          retries_injected[c][k]++;
        end
        arrival_quota = (c % 2 == 0) ? 0 : 3;
        add_arrival(RXC_CTX_DATA, ctx, k, 1, bytes);
        plans.delete(i);
      end
    end

    // the partner resends what we refused
    while (retries_scanned < retries_seen.size()) begin
      erm_hdr_t hdr;
      hdr = retries_seen[retries_scanned].pkt.hdr;
      for (int c = 0; c < RANDOM_CTX; c++) begin
        if (hdr.comm == comm_id_t'(RANDOM_CTX_BASE + c + 3)) begin
          plans.push_back('{cycle + $urandom_range(5, 60), c, int'(hdr.chunk)});
        end
      end
      retries_scanned++;
    end

    // finished pairs open the window
    while (done_scanned < pair_done_seen.size()) begin
      int c;
      c = int'(pair_done_seen[done_scanned].ctx) - RANDOM_CTX_BASE;
      if (c >= 0 && c < RANDOM_CTX) begin
        in_flight[c]--;
        finished[c]++;
      end
      done_scanned++;
    end

    all_done = 1'b1;
    foreach (finished[c]) if (finished[c] != RANDOM_PAIRS) all_done = 1'b0;
    if (all_done) break;
  end
  wait_idle(50);

  // every pair combined once, done once, every retry ahead of the stamp
  total = 0;
  foreach (finished[c]) total += finished[c];
  check(total == RANDOM_CTX * RANDOM_PAIRS, $sformatf("random: %0d of %0d pairs done", total,
                                                      RANDOM_CTX * RANDOM_PAIRS));
  foreach (sends_seen[s]) begin
    erm_send_t send;
    send = sends_seen[s].send;
    if (!send.resend) begin
      foreach (retries_seen[r]) begin
        if (retries_seen[r].pkt.hdr.comm == send.comm && retries_seen[r].pkt.hdr.chunk ==
            send.chunk - 64) begin
          check(retries_seen[r].index < send.stamp,
                $sformatf("random: retry %0d for chunk %0d not covered by stamp %0d",
                          retries_seen[r].index, send.chunk - 64, send.stamp));
        end
      end
    end
  end
  begin
    int announces;
    int resends;
    int injected;
    announces = 0;
    resends = 0;
    injected = 0;
    foreach (cmb_seen[i]) if (cmb_seen[i].announce) announces++;
    foreach (sends_seen[s]) if (sends_seen[s].send.resend) resends++;
    foreach (retries_injected[c, k]) injected += retries_injected[c][k];
    check(resends == injected, $sformatf("random: %0d resends for %0d retries", resends, injected));
    check(count_cnt(CNT_DUPLICATE) == 0, "random: no duplicates");
    check(u_dut.u_pool.valid_q == '0 && u_dut.u_pool.free_avail_q == 7'd64,
          "random: pool empty at the end");
    $display("uxp random: %0d pairs, %0d announces, %0d retries sent, %0d resends, %0d pooled",
             total, announces, retries_seen.size(), resends, count_cnt(CNT_POOL_ADMIT));
  end
endtask
