// A burst of retries for one context, more than the holdoff can hold at once

localparam int unsigned BURST_CTX = 60;
localparam int unsigned BURST_PAIRS = 16;
localparam int unsigned BURST_HOLDOFF = 300;

function automatic int count_resends(int ctx, int pair);
  int count;
  count = 0;
  foreach (sends_seen[s]) begin
    if (sends_seen[s].send.ctx == ctx && sends_seen[s].send.pair == pair &&
        sends_seen[s].send.resend)
      count++;
  end
  return count;
endfunction

task automatic run_retry_burst();
  int index;
  int first_retry;
  clear_seen();
  regs_all_ctl.retry_holdoff = 16'(BURST_HOLDOFF);

  // every pair posted, so every send is out and no partner chunk has come
  for (int p = 0; p < BURST_PAIRS; p++) begin
    post_queue.push_back(make_post(BURST_CTX, p, 100 + p, 200 + p, 2, 128, 1, 1));
  end
  wait_idle();
  check(sends_seen.size() == BURST_PAIRS, "retry burst: every send released");

  // The retries arrive back to back, all within one holdoff, so the engine must
  // hold every one of them or stall the receive path until it can.
  first_retry = header_accept_cycle.size();
  for (int p = 0; p < BURST_PAIRS; p++) begin
    add_arrival(RXC_RETRY, BURST_CTX, 200 + p, 2, 0);
  end
  wait_idle(3 * BURST_HOLDOFF);
  check(count_cnt(CNT_RETRY_RCVD) == BURST_PAIRS, "retry burst: every retry counted");
  for (int p = 0; p < BURST_PAIRS; p++) begin
    check(count_resends(BURST_CTX, p) == 1, $sformatf("retry burst: one resend for pair %0d", p));
    index = find_send(BURST_CTX, p, 1);
    if (index >= 0) begin
      check(sends_seen[index].cycle >= header_accept_cycle[first_retry+p] + BURST_HOLDOFF,
            $sformatf("retry burst: resend of pair %0d not before the holdoff", p));
      check(sends_seen[index].send.chunk == chunk_t'(200 + p), $sformatf(
            "retry burst: resend of pair %0d keeps its chunk", p));
    end
  end

  // the partner chunks close every pair
  for (int p = 0; p < BURST_PAIRS; p++) begin
    add_arrival(RXC_CTX_DATA, BURST_CTX, 100 + p, 2, 128);
  end
  wait_idle(100);
  for (int p = 0; p < BURST_PAIRS; p++) begin
    check(count_done(BURST_CTX, p) == 1, $sformatf("retry burst: pair %0d done", p));
  end

  regs_all_ctl.retry_holdoff = 16'(HOLDOFF);
  clear_seen();
endtask
