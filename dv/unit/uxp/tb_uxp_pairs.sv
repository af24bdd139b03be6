// Pair state test: retries and kills that race the done picker and the fast report
// The events are driven at the falling edge from what the unit shows in that cycle, and the model
// counts are plain ints, so these lint checks are off for this file.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_uxp_pairs;
  import erm_pkg::*;

  localparam int N_SLOTS = N_CTX * N_PAIRS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                        init_valid;
  ctx_id_t                     init_ctx;
  pair_id_t                    init_pair;
  logic                        init_recv;
  logic                        init_send;
  logic                        init_early;
  logic                        owe_valid;
  ctx_id_t                     owe_ctx;
  pair_id_t                    owe_pair;
  logic                        early_valid;
  ctx_id_t                     early_ctx;
  pair_id_t                    early_pair;
  logic                        early_taken;
  logic                        match_done_valid;
  erm_dma_done_t               match_done;
  logic                        cmb_done_valid;
  erm_dma_done_t               cmb_done;
  logic                        hostwr_done_valid;
  erm_dma_done_t               hostwr_done;
  logic                        sent_valid;
  erm_dma_done_t               sent;
  logic                        kill_valid;
  ctx_id_t                     kill_ctx;
  logic          [N_SLOTS-1:0] pair_active;
  logic                        done_valid;
  erm_dma_done_t               done;

  erm_uxp_pairs u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_valid       (init_valid),
      .init_ctx         (init_ctx),
      .init_pair        (init_pair),
      .init_recv        (init_recv),
      .init_send        (init_send),
      .init_early       (init_early),
      .owe_valid        (owe_valid),
      .owe_ctx          (owe_ctx),
      .owe_pair         (owe_pair),
      .early_valid      (early_valid),
      .early_ctx        (early_ctx),
      .early_pair       (early_pair),
      .early_taken      (early_taken),
      .match_done_valid (match_done_valid),
      .match_done       (match_done),
      .cmb_done_valid   (cmb_done_valid),
      .cmb_done         (cmb_done),
      .hostwr_done_valid(hostwr_done_valid),
      .hostwr_done      (hostwr_done),
      .sent_valid       (sent_valid),
      .sent             (sent),
      .pairless_valid   (1'b0),
      .pairless_ctx     ('0),
      .pairless_pair    ('0),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .pair_active      (pair_active),
      .done_valid       (done_valid),
      .done             (done)
  );

  // model
  int owed[N_SLOTS];
  int recv_wait[N_SLOTS];
  int live[N_SLOTS];
  int dones[N_SLOTS];
  int checks;
  int errors;
  int races;
  bit early_expect;

  function automatic int slot(int ctx, int pair);
    return ctx * N_PAIRS + pair;
  endfunction

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      $error("uxp pairs: %s", what);
      errors++;
    end
  endtask

  // reports against the model, and events into it, at every rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (done_valid) begin
        int s;
        string name;
        s = slot(int'(done.ctx), int'(done.pair));
        name = $sformatf("pair %0d/%0d", done.ctx, done.pair);
        check(live[s] == 1, {name, " done while not live"});
        check(owed[s] == 0 && recv_wait[s] == 0, {name, " done with a send owed"});
        check(!pair_active[s], {name, " still active as its done goes out"});
        live[s] = 0;
        dones[s]++;
      end
      if (init_valid) begin
        live[slot(int'(init_ctx), int'(init_pair))] = 1;
        owed[slot(int'(init_ctx), int'(init_pair))] = int'(init_send);
        recv_wait[slot(int'(init_ctx), int'(init_pair))] = int'(init_recv);
      end
      if (owe_valid) owed[slot(int'(owe_ctx), int'(owe_pair))]++;
      if (sent_valid) owed[slot(int'(sent.ctx), int'(sent.pair))]--;
      if (match_done_valid) recv_wait[slot(int'(match_done.ctx), int'(match_done.pair))] = 0;
      if (cmb_done_valid) recv_wait[slot(int'(cmb_done.ctx), int'(cmb_done.pair))] = 0;
      if (early_valid) check(early_taken == early_expect, "early beat taken against the post");
      if (early_taken) recv_wait[slot(int'(early_ctx), int'(early_pair))] = 0;
      if (kill_valid) begin
        for (int pair = 0; pair < N_PAIRS; pair++) begin
          live[slot(int'(kill_ctx), pair)] = 0;
          owed[slot(int'(kill_ctx), pair)] = 0;
          recv_wait[slot(int'(kill_ctx), pair)] = 0;
        end
      end
    end
  end

  task automatic quiet();
    init_valid = 1'b0;
    owe_valid = 1'b0;
    early_valid = 1'b0;
    match_done_valid = 1'b0;
    cmb_done_valid = 1'b0;
    hostwr_done_valid = 1'b0;
    sent_valid = 1'b0;
    kill_valid = 1'b0;
  endtask

  task automatic step();
    @(negedge clk);
    quiet();
  endtask

  task automatic post(int ctx, int pair, bit recv, bit send);
    init_valid = 1'b1;
    init_ctx   = ctx_id_t'(ctx);
    init_pair  = pair_id_t'(pair);
    init_recv  = recv;
    init_send  = send;
    init_early = 1'b0;
    step();
  endtask

  // The matcher accepts a retry only for a pair the unit shows active, as here.
  function automatic bit retry(int ctx, int pair);
    if (!pair_active[slot(ctx, pair)]) return 1'b0;
    owe_valid = 1'b1;
    owe_ctx   = ctx_id_t'(ctx);
    owe_pair  = pair_id_t'(pair);
    return 1'b1;
  endfunction

  // Pair A owes a send and pair B a receive, and both finish in one cycle. The fast report takes B
  // and A waits for the picker, which grants A's context three cycles later and takes A in the
  // cycle after. A retry for A comes in the pick cycle or one or two cycles ahead of it, so A must
  // wait for the resend.
  task automatic pick_race(int ctx_a, int ctx_b, int pair, int lead);
    bit taken;
    dones[slot(ctx_a, pair)] = 0;
    dones[slot(ctx_b, pair)] = 0;
    post(ctx_a, pair, 1'b0, 1'b1);
    post(ctx_b, pair, 1'b1, 1'b0);
    repeat (3) step();
    sent_valid = 1'b1;
    sent = '{ctx: ctx_id_t'(ctx_a), pair: pair_id_t'(pair)};
    cmb_done_valid = 1'b1;
    cmb_done = '{ctx: ctx_id_t'(ctx_b), pair: pair_id_t'(pair)};
    step();
    repeat (3 - lead) step();
    if (lead == 0) begin
      check(u_dut.pick_valid_q && u_dut.pick_ctx_q == ctx_id_t'(ctx_a),
            "picker not at the context four cycles after its pair finished");
    end
    taken = retry(ctx_a, pair);
    races += int'(taken);
    step();
    check(taken, "no retry met the picker");
    repeat (12) step();
    check(dones[slot(ctx_a, pair)] == 0, "pair reported done before its resend left");
    sent_valid = 1'b1;
    sent = '{ctx: ctx_id_t'(ctx_a), pair: pair_id_t'(pair)};
    step();
    repeat (12) step();
    check(dones[slot(ctx_a, pair)] == 1 && dones[slot(ctx_b, pair)] == 1,
          "each pair reported done once");
  endtask

  task automatic send_done(int ctx, int pair);
    sent_valid = 1'b1;
    sent = '{ctx: ctx_id_t'(ctx), pair: pair_id_t'(pair)};
    step();
  endtask

  // A send-only pair reported by the fast path. In the cycle its done goes out the matcher must
  // no longer see it active, or a retry taken then would owe a send after the done.
  task automatic fast_race(int ctx, int pair);
    int races_before;
    dones[slot(ctx, pair)] = 0;
    post(ctx, pair, 1'b0, 1'b1);
    repeat (3) step();
    send_done(ctx, pair);
    races_before = races;
    check(done_valid && done.ctx == ctx_id_t'(ctx) && done.pair == pair_id_t'(pair),
          "fast report a cycle after the send");
    if (retry(ctx, pair)) races++;
    step();
    repeat (12) step();
    check(races == races_before, "retry accepted in the cycle of the fast report");
    check(dones[slot(ctx, pair)] == 1, "fast pair reported once");
  endtask

  // A retry in the cycle of the send that would finish the pair makes it wait for the resend.
  task automatic fast_retry(int ctx, int pair);
    dones[slot(ctx, pair)] = 0;
    post(ctx, pair, 1'b0, 1'b1);
    repeat (3) step();
    check(retry(ctx, pair), "pair not active in the cycle of its send");
    send_done(ctx, pair);
    check(!done_valid, "fast report with a retry taken in the cycle of the send");
    repeat (12) step();
    check(dones[slot(ctx, pair)] == 0, "fast report with a resend owed");
    send_done(ctx, pair);
    repeat (12) step();
    check(dones[slot(ctx, pair)] == 1, "retried pair reported once after its resend");
  endtask

  // The matcher sees a pair active in the cycle after its post, while the post is still in the
  // event registers.
  task automatic post_retry(int ctx, int pair);
    dones[slot(ctx, pair)] = 0;
    post(ctx, pair, 1'b0, 1'b1);
    check(retry(ctx, pair), "pair not active in the cycle after its post");
    step();
    repeat (3) step();
    send_done(ctx, pair);
    repeat (12) step();
    check(dones[slot(ctx, pair)] == 0, "pair reported with one of two sends owed");
    send_done(ctx, pair);
    repeat (12) step();
    check(dones[slot(ctx, pair)] == 1, "pair reported once after both sends");
  endtask

  // A post that hits a header-only pool entry finishes its pair in its own decision, and the fast
  // report takes it.
  task automatic header_only(int ctx, int pair);
    dones[slot(ctx, pair)] = 0;
    match_done_valid = 1'b1;
    match_done = '{ctx: ctx_id_t'(ctx), pair: pair_id_t'(pair)};
    post(ctx, pair, 1'b1, 1'b0);
    step();
    check(done_valid && done.ctx == ctx_id_t'(ctx) && done.pair == pair_id_t'(pair),
          "header-only pair reported two cycles after its post");
    repeat (12) step();
    check(dones[slot(ctx, pair)] == 1, "header-only pair reported once");
  endtask

  // The last beat of an early pair's receive finishes it as it enters the ALU, also in the cycle
  // after its post, and a pair not posted as early ignores the beat.
  task automatic early_beat(int ctx, int pair, bit early, int wait_cycles);
    dones[slot(ctx, pair)] = 0;
    init_early = early;
    init_valid = 1'b1;
    init_ctx = ctx_id_t'(ctx);
    init_pair = pair_id_t'(pair);
    init_recv = 1'b1;
    init_send = 1'b0;
    step();
    repeat (wait_cycles) step();
    early_valid = 1'b1;
    early_ctx = ctx_id_t'(ctx);
    early_pair = pair_id_t'(pair);
    early_expect = early;
    step();
    check(done_valid == early, "early pair reported a cycle after its beat");
    if (!early) begin
      match_done_valid = 1'b1;
      match_done = '{ctx: ctx_id_t'(ctx), pair: pair_id_t'(pair)};
      step();
    end
    repeat (12) step();
    check(dones[slot(ctx, pair)] == 1, "early pair reported once");
  endtask

  // A kill with the finishing event, or in the cycle before it, drops the report.
  task automatic kill_race(int ctx, int pair, bit early);
    dones[slot(ctx, pair)] = 0;
    post(ctx, pair, 1'b0, 1'b1);
    repeat (3) step();
    kill_valid = 1'b1;
    kill_ctx   = ctx_id_t'(ctx);
    if (early) step();
    sent_valid = 1'b1;
    sent = '{ctx: ctx_id_t'(ctx), pair: pair_id_t'(pair)};
    step();
    repeat (12) step();
    check(dones[slot(ctx, pair)] == 0, "pair of a killed context reported");
  endtask

  initial begin
    #20000;
    $error("uxp pairs: test did not finish");
    $finish;
  end

  initial begin
    quiet();
    kill_ctx = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) step();

    for (int pair = 0; pair < 4; pair++) begin
      for (int lead = 0; lead < 3; lead++) begin
        pick_race(5, 9, pair, lead);
        pick_race(9, 5, pair, lead);
        pick_race(3, 4, pair + 8, lead);
      end
    end
    for (int pair = 0; pair < 4; pair++) fast_race(7, pair);
    for (int pair = 0; pair < 4; pair++) fast_retry(7, pair);
    for (int pair = 0; pair < 4; pair++) post_retry(6, pair + 16);
    for (int pair = 0; pair < 4; pair++) header_only(6, pair + 24);
    early_beat(13, 1, 1'b1, 0);
    early_beat(13, 2, 1'b1, 3);
    early_beat(13, 3, 1'b0, 3);
    kill_race(11, 2, 1'b0);
    kill_race(12, 3, 1'b1);

    check(races == 36, $sformatf("%0d retries met the picker, 36 planned", races));
    $display("tb_uxp_pairs: %0d checks, %0d errors", checks, errors);
    $finish;
  end

endmodule
