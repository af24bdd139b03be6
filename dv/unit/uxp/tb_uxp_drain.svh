// Drain beat of a kill while receives and replays of other contexts keep the combine path busy

task automatic run_drain_turn();
  int unsigned kill_cycle;
  int unsigned waited;
  int          open_ctx;
  bit          atomic;
  clear_seen();

  // Four 16-line chunks of contexts 56 to 59 wait in the pool. Eight 16-line receives of
  // contexts 20 to 27 then arrive back to back while the posts of 56 to 59 replay the pool, so
  // RX and the replay take turns on the path without a gap. Context 30 is killed while both ask.
  arrival_quota = 16;
  for (int c = 56; c < 60; c++) add_arrival(RXC_CTX_DATA, c, 6, 3, 2048);
  wait_idle();
  check(count_cnt(CNT_POOL_ADMIT) == 4, "drain turn: four chunks pooled");
  for (int c = 20; c < 28; c++) post_queue.push_back(make_post(c, 0, 6, 7, 3, 2048, 1, 0));
  post_queue.push_back(make_post(30, 0, 6, 7, 3, 2048, 1, 0));
  wait_idle(5);
  for (int c = 20; c < 28; c++) add_arrival(RXC_CTX_DATA, c, 6, 3, 2048);
  for (int c = 56; c < 60; c++) post_queue.push_back(make_post(c, 0, 6, 7, 3, 2048, 1, 0));
  while (!(u_dut.replay_request && u_dut.steer_request)) @(posedge clk);
  seq_uxp_kill_valid <= 1'b1;
  seq_uxp_kill_ctx   <= 6'd30;
  kill_cycle = cycle;
  @(posedge clk);
  seq_uxp_kill_valid <= 1'b0;
  waited = 0;
  while (!(u_dut.drain_sent_valid && u_dut.drain_sent_ctx == 6'd30) && waited < 400) begin
    @(posedge clk);
    waited++;
  end
  $display(
      "uxp drain turn: drain beat on the combine path %0d cycles after the kill, %0d RX beats still queued",
      cycle - kill_cycle, rx_queue.size());
  check(waited < 400, "drain turn: drain beat sent");
  check(cycle - kill_cycle <= 4 + 17 + 2, "drain turn: drain within the rest of one packet");
  check(rx_queue.size() != 0, "drain turn: drain ahead of the receives still queued");
  wait_idle(100);
  check(killed_seen.size() == 1 && killed_seen[0] == 30, "drain turn: killed reported");

  // no drain beat falls inside a receive, and every receive is whole
  atomic   = 1'b1;
  open_ctx = -1;
  foreach (cmb_seen[i]) begin
    if (cmb_seen[i].announce) begin
      if (open_ctx >= 0) atomic = 1'b0;
      open_ctx = int'(cmb_seen[i].recv.ctx);
    end else if (cmb_seen[i].drain) begin
      if (open_ctx >= 0) atomic = 1'b0;
    end else begin
      if (open_ctx != int'(cmb_seen[i].recv.ctx)) atomic = 1'b0;
      if (cmb_seen[i].last) open_ctx = -1;
    end
  end
  check(atomic, "drain turn: receives stay whole around the drain beat");
  for (int c = 20; c < 28; c++) check(count_done(c, 0) == 1, "drain turn: other receives done");
  for (int c = 56; c < 60; c++) check(count_done(c, 0) == 1, "drain turn: replays done");
  arrival_quota = 0;
  clear_seen();
endtask
