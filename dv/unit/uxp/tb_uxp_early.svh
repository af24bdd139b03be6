// Early step-0 sends answered after their pair, and kills that wait only for started sends

localparam int unsigned EARLY_CTX = 20;
localparam int unsigned HOLD_CTX = 21;

function automatic erm_post_t make_early_post(int ctx, int chunk, int step, int bytes);
  erm_post_t post;
  post = make_post(ctx, chunk % N_PAIRS, 0, chunk, step, bytes, 0, 1);
  post.send.early = 1'b1;
  post.send.src = SRC_HOST;
  post.send.src_addr = addr_t'(64'h4000_0000 + chunk * 'h1000);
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

task automatic run_early();
  int index;
  int killed_at;
  clear_seen();

  // the early send leaves and its send-only pair closes
  post_queue.push_back(make_early_post(EARLY_CTX, 35, 0, 256));
  wait_idle(20);
  check(count_done(EARLY_CTX, 3) == 1, "early: send-only pair done after its send");

  // a retry after the close becomes one resend from host memory
  add_arrival(RXC_RETRY, EARLY_CTX, 35, 0, 0);
  wait_idle(HOLDOFF + 20);
  index = find_send(EARLY_CTX, 3, 1);
  check(index >= 0, "early: retry after the close answered");
  if (index >= 0) begin
    check(
        sends_seen[index].send.src == SRC_HOST && sends_seen[index].send.early &&
              sends_seen[index].send.src_addr == addr_t'(64'h4000_0000 + 35 * 'h1000),
        "early: resend read again from the source");
  end
  check(count_done(EARLY_CTX, 3) == 1, "early: the resend reports no pair");

  // a retry for another step of the chunk finds no entry
  add_arrival(RXC_RETRY, EARLY_CTX, 35, 1, 0);
  wait_idle(HOLDOFF + 20);
  check(count_sends(EARLY_CTX, 35, 1) == 1, "early: retry for another step dropped");

  // The resend's done must not count for a later pair of the same slot. The resend is released
  // first, so its done comes first and is the one left out.
  tx_done_delay = 150;
  add_arrival(RXC_RETRY, EARLY_CTX, 35, 0, 0);
  wait_idle(HOLDOFF + 5);
  post_queue.push_back(make_post(EARLY_CTX, 3, 67, 36, 1, 0, 0, 1));
  wait_idle(5);
  check(count_sends(EARLY_CTX, 35, 1) == 2, "early: second retry answered");
  while (send_done_pending.size() == 2) @(posedge clk);
  repeat (5) @(posedge clk);
  check(count_done(EARLY_CTX, 3) == 1, "early: later pair waits for its own send");
  while (send_done_pending.size() != 0) @(posedge clk);
  repeat (5) @(posedge clk);
  check(count_done(EARLY_CTX, 3) == 2, "early: later pair done after its own send");
  tx_done_delay = 6;

  // a retry for an early send of an aborting context is not answered
  ctx_aborting[EARLY_CTX] = 1'b1;
  add_arrival(RXC_RETRY, EARLY_CTX, 35, 0, 0);
  wait_idle(HOLDOFF + 20);
  check(count_sends(EARLY_CTX, 35, 1) == 2, "early: no resend while aborting");
  ctx_aborting[EARLY_CTX] = 1'b0;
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
