// Proof harness for the sequencer's context table: no context given twice, no kill held by a post
module erm_seq_ctx_prop
  import erm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                admit_valid,
    input logic                admit_early_abort,
    input logic                admit_fold,
    input logic                admit_doubling,
    input npages_t             admit_pages,
    input cq_id_t              admit_cq,
    input logic                alloc_accept_valid,
    input logic                alloc_skip_valid,
    input logic                scr_seq_alloc_done,
    input npages_t             scr_seq_alloc_pages,
    input logic    [N_CTX-1:0] ctx_done,
    input logic    [N_CTX-1:0] ctx_quiet,
    input logic    [N_CTX-1:0] post_hold,
    input logic    [N_CTX-1:0] dma_seq_ctx_busy,
    input logic    [N_CTX-1:0] ctx_dead,
    input logic    [N_CTX-1:0] abort_req,
    input logic                seq_uxp_kill_valid,
    input ctx_id_t             seq_uxp_kill_ctx,
    input logic                uxp_seq_killed_valid,
    input ctx_id_t             uxp_seq_killed_ctx,
    input logic                notify_done_valid,
    input ctx_id_t             notify_done_ctx,
    input logic                scr_seq_free_ready,
    input logic                scr_seq_free_done,
    input logic    [ N_CQ-1:0] cq_seq_ready,
    input logic                cpl_ready,
    input logic                cpl_done_valid,
    input logic                cpl_bounce_valid,
    input ctx_id_t             cpl_done_ctx
);

  localparam int unsigned PEND_W = 3;

  // only the context life is checked here
  // verilator lint_off UNUSEDSIGNAL
  logic                      free_ctx_valid;
  ctx_id_t                   free_ctx;
  logic          [N_CTX-1:0] ctx_run;
  logic          [N_CTX-1:0] ctx_abort;
  erm_ctx_key_t  [N_CTX-1:0] ctx_keys;
  logic          [N_CTX-1:0] ctx_abortable;
  logic          [N_CTX-1:0] ctx_fold;
  logic          [N_CTX-1:0] ctx_doubling;
  logic          [      3:0] ctx_steps              [N_CTX];
  status_e                   ctx_reason             [N_CTX];
  logic          [N_CTX-1:0] kill_want;
  logic          [N_CTX-1:0] notify_want;
  logic                      seq_scr_free_valid;
  erm_page_req_t             seq_scr_free;
  logic                      cpl_valid;
  ctx_id_t                   cpl_ctx;
  status_e                   cpl_status;
  logic                      seq_comm_release_valid;
  comm_id_t                  seq_comm_release_comm;
  gen_t                      seq_comm_release_gen;
  logic                      seq_wd_stop_valid;
  ctx_id_t                   seq_wd_stop_ctx;
  logic                      seq_regs_idle;
  logic          [  CTX_W:0] seq_regs_live_count;
  // verilator lint_on UNUSEDSIGNAL

  status_e                   abort_reason           [N_CTX];
  ctx_id_t                   alloc_accept_ctx;

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      abort_reason[c] = ST_ABORT_WATCHDOG;
    end
  end

  erm_seq_ctx u_ctx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .admit_valid           (admit_valid),
      .admit_ctx             (free_ctx),
      .admit_comm            ('0),
      .admit_gen             ('0),
      .admit_seq             ('0),
      .admit_cq              (admit_cq),
      .admit_pages           (admit_pages),
      .admit_fold            (admit_fold),
      .admit_doubling        (admit_doubling),
      .admit_steps           ('0),
      .admit_early_abort     (admit_early_abort),
      .alloc_accept_valid    (alloc_accept_valid),
      .alloc_accept_ctx      (alloc_accept_ctx),
      .alloc_skip_valid      (alloc_skip_valid),
      .scr_seq_alloc_done    (scr_seq_alloc_done),
      .scr_seq_alloc_pages   (scr_seq_alloc_pages),
      .free_ctx_valid        (free_ctx_valid),
      .free_ctx              (free_ctx),
      .ctx_run               (ctx_run),
      .ctx_abort             (ctx_abort),
      .ctx_done              (ctx_done),
      .ctx_quiet             (ctx_quiet),
      .post_hold             (post_hold),
      .dma_seq_ctx_busy      (dma_seq_ctx_busy),
      .ctx_dead              (ctx_dead),
      .abort_req             (abort_req),
      .abort_reason          (abort_reason),
      .ctx_keys              (ctx_keys),
      .ctx_abortable         (ctx_abortable),
      .ctx_fold              (ctx_fold),
      .ctx_doubling          (ctx_doubling),
      .ctx_steps             (ctx_steps),
      .ctx_reason            (ctx_reason),
      .kill_want             (kill_want),
      .seq_uxp_kill_valid    (seq_uxp_kill_valid),
      .seq_uxp_kill_ctx      (seq_uxp_kill_ctx),
      .uxp_seq_killed_valid  (uxp_seq_killed_valid),
      .uxp_seq_killed_ctx    (uxp_seq_killed_ctx),
      .notify_want           (notify_want),
      .notify_done_valid     (notify_done_valid),
      .notify_done_ctx       (notify_done_ctx),
      .seq_scr_free_valid    (seq_scr_free_valid),
      .scr_seq_free_ready    (scr_seq_free_ready),
      .seq_scr_free          (seq_scr_free),
      .scr_seq_free_done     (scr_seq_free_done),
      .cq_seq_ready          (cq_seq_ready),
      .cpl_valid             (cpl_valid),
      .cpl_ready             (cpl_ready),
      .cpl_ctx               (cpl_ctx),
      .cpl_status            (cpl_status),
      .cpl_done_valid        (cpl_done_valid),
      .cpl_bounce_valid      (cpl_bounce_valid),
      .cpl_done_ctx          (cpl_done_ctx),
      .seq_comm_release_valid(seq_comm_release_valid),
      .seq_comm_release_comm (seq_comm_release_comm),
      .seq_comm_release_gen  (seq_comm_release_gen),
      .seq_wd_stop_valid     (seq_wd_stop_valid),
      .seq_wd_stop_ctx       (seq_wd_stop_ctx),
      .seq_regs_idle         (seq_regs_idle),
      .seq_regs_live_count   (seq_regs_live_count)
  );

  // The proof starts from this flag's initial value, and disable iff samples
  // the asynchronous reset of the design.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // shadow of the other units
  logic    [ N_CTX-1:0] live_q;
  logic    [ N_CTX-1:0] pages_held_q;
  logic    [ N_CTX-1:0] kill_sent_q;
  logic    [ N_CTX-1:0] cpl_out_q;
  logic                 admit_last_q;
  logic                 alloc_wanted_q;
  logic    [PEND_W-1:0] allocs_open_q;
  logic    [PEND_W-1:0] frees_open_q;
  ctx_id_t              alloc_order_q  [4];
  ctx_id_t              free_order_q   [4];
  logic    [ N_CTX-1:0] free_sent_q;
  logic    [ N_CTX-1:0] ended_q;
  logic                 counted_q;
  logic    [   CTX_W:0] live_count_q;
  logic                 free_fire;
  logic                 cpl_fire;

  assign free_fire = seq_scr_free_valid && scr_seq_free_ready;
  assign cpl_fire  = cpl_valid && cpl_ready;

  // Admission runs one command through several states, so two admissions are
  // never in adjacent cycles. Its allocation request follows the admission.
  always_comb begin
    if (rst_n) begin
      if (admit_valid) assume (free_ctx_valid && !admit_last_q && !alloc_wanted_q);
      if (alloc_accept_valid) assume (alloc_wanted_q && allocs_open_q < PEND_W'(4));
      if (alloc_skip_valid) assume (alloc_wanted_q && !alloc_accept_valid);
      if (scr_seq_alloc_done) assume (allocs_open_q != '0);
      if (scr_seq_free_done) assume (frees_open_q != '0);
      if (seq_uxp_kill_valid) assume (kill_want[seq_uxp_kill_ctx]);
      if (uxp_seq_killed_valid) assume (kill_sent_q[uxp_seq_killed_ctx]);
      if (notify_done_valid) assume (notify_want[notify_done_ctx]);
      if (cpl_done_valid || cpl_bounce_valid) assume (cpl_out_q[cpl_done_ctx] && !cpl_fire);
      assume (!(cpl_done_valid && cpl_bounce_valid));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q         <= '0;
      pages_held_q   <= '0;
      kill_sent_q    <= '0;
      cpl_out_q      <= '0;
      admit_last_q   <= 1'b0;
      free_sent_q    <= '0;
      ended_q        <= '0;
      counted_q      <= 1'b0;
      live_count_q   <= '0;
      alloc_wanted_q <= 1'b0;
      allocs_open_q  <= '0;
      frees_open_q   <= '0;
    end else begin
      admit_last_q <= admit_valid;
      counted_q    <= 1'b1;
      live_count_q <= (CTX_W + 1)'($countones(live_q));
      if (admit_valid) begin
        live_q[free_ctx] <= 1'b1;
        alloc_wanted_q   <= 1'b1;
      end
      if (scr_seq_alloc_done) begin
        pages_held_q[alloc_order_q[0]] <= 1'b1;
        alloc_order_q[0] <= alloc_order_q[1];
        alloc_order_q[1] <= alloc_order_q[2];
        alloc_order_q[2] <= alloc_order_q[3];
      end
      if (alloc_accept_valid) begin
        alloc_wanted_q <= 1'b0;
        alloc_order_q[allocs_open_q-PEND_W'(scr_seq_alloc_done)] <= alloc_accept_ctx;
      end
      // a withdrawn request leaves the context with no pages, which it still frees
      if (alloc_skip_valid) begin
        alloc_wanted_q <= 1'b0;
        pages_held_q[alloc_accept_ctx] <= 1'b1;
      end
      allocs_open_q <= allocs_open_q + PEND_W'(alloc_accept_valid) - PEND_W'(scr_seq_alloc_done);

      if (scr_seq_free_done) begin
        pages_held_q[free_order_q[0]] <= 1'b0;
        free_sent_q[free_order_q[0]] <= 1'b0;
        free_order_q[0] <= free_order_q[1];
        free_order_q[1] <= free_order_q[2];
        free_order_q[2] <= free_order_q[3];
      end
      if (free_fire) begin
        free_order_q[frees_open_q-PEND_W'(scr_seq_free_done)] <= seq_scr_free.ctx;
        free_sent_q[seq_scr_free.ctx] <= 1'b1;
      end
      frees_open_q <= frees_open_q + PEND_W'(free_fire) - PEND_W'(scr_seq_free_done);

      if (seq_uxp_kill_valid) begin
        kill_sent_q[seq_uxp_kill_ctx] <= 1'b1;
      end
      if (cpl_fire) begin
        cpl_out_q[cpl_ctx] <= 1'b1;
      end
      if (cpl_done_valid || cpl_bounce_valid) begin
        cpl_out_q[cpl_done_ctx] <= 1'b0;
      end
      if (cpl_done_valid) begin
        live_q[cpl_done_ctx]      <= 1'b0;
        ended_q[cpl_done_ctx]     <= 1'b1;
        kill_sent_q[cpl_done_ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (admit_valid) begin
      alloc_accept_ctx <= free_ctx;
    end
  end

  // contexts
  a_admit_free_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      !admit_valid || (!live_q[free_ctx] && !ctx_keys[free_ctx].valid));

  a_key_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cpl_done_valid || ctx_keys[cpl_done_ctx].valid);

  a_live_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !counted_q || seq_regs_live_count == live_count_q);

`ifdef PAGES
  // pages
  a_free_holds_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      !free_fire || (pages_held_q[seq_scr_free.ctx] && !free_sent_q[seq_scr_free.ctx]));

  a_pages_back_before_reuse :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cpl_done_valid || !(pages_held_q[cpl_done_ctx] || free_sent_q[cpl_done_ctx]));

  // Invariants of the page handshakes. The harness's queues of allocations
  // and frees are the table's own, every context in them waits in the state
  // they answer, and a context holds pages from its allocation until its free
  // comes back.
  localparam logic [2:0] STATE_ALLOC = 3'd1;
  localparam logic [2:0] STATE_RUN = 3'd2;
  localparam logic [2:0] STATE_KILL = 3'd3;
  localparam logic [2:0] STATE_PAGES = 3'd4;

  logic             alloc_queue_same;
  logic             free_queue_same;
  logic [N_CTX-1:0] in_alloc_queue;
  logic [N_CTX-1:0] in_free_queue;

  always_comb begin
    alloc_queue_same = (32'(allocs_open_q) == 32'(u_ctx.u_alloc_pend.count_q)) &&
        (32'(u_ctx.u_alloc_pend.count_q) <= 4) &&
        (u_ctx.u_alloc_pend.wr_ptr_q == 2'(u_ctx.u_alloc_pend.rd_ptr_q +
        2'(u_ctx.u_alloc_pend.count_q)));
    free_queue_same = (32'(frees_open_q) == 32'(u_ctx.u_free_pend.count_q)) &&
        (32'(u_ctx.u_free_pend.count_q) <= 4) &&
        (u_ctx.u_free_pend.wr_ptr_q == 2'(u_ctx.u_free_pend.rd_ptr_q +
        2'(u_ctx.u_free_pend.count_q)));
    in_alloc_queue = '0;
    in_free_queue = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      if (k < 32'(allocs_open_q)) begin
        if (alloc_order_q[k] != u_ctx.u_alloc_pend.mem_q[2'(u_ctx.u_alloc_pend.rd_ptr_q + 2'(k))] ||
            in_alloc_queue[alloc_order_q[k]]) begin
          alloc_queue_same = 1'b0;
        end
        in_alloc_queue[alloc_order_q[k]] = 1'b1;
      end
      if (k < 32'(frees_open_q)) begin
        if (free_order_q[k] != u_ctx.u_free_pend.mem_q[2'(u_ctx.u_free_pend.rd_ptr_q + 2'(k))] ||
            in_free_queue[free_order_q[k]]) begin
          free_queue_same = 1'b0;
        end
        in_free_queue[free_order_q[k]] = 1'b1;
      end
    end
  end

  a_alloc_queue :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_queue_same);

  a_free_queue :
  assert property (@(posedge clk) disable iff (!rst_n) free_queue_same);

  for (genvar c = 0; c < N_CTX; c++) begin : g_pages
    logic [2:0] state;
    logic       wanted;
    logic       requested;
    assign state = 3'(u_ctx.state_q[c]);
    assign wanted = alloc_wanted_q && alloc_accept_ctx == ctx_id_t'(c);
    assign requested = u_ctx.free_req_q && u_ctx.free_req_ctx_q == ctx_id_t'(c);

    a_pages_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        pages_held_q[c] == (state == STATE_RUN || state == STATE_KILL || state == STATE_PAGES));

    a_alloc_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state == STATE_ALLOC) == (in_alloc_queue[c] || wanted) && !(in_alloc_queue[c] && wanted));

    a_free_sent_queued :
    assert property (@(posedge clk) disable iff (!rst_n) free_sent_q[c] == in_free_queue[c]);

    a_no_free_before_pages :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_ctx.free_sent_q[c] || !(state == STATE_ALLOC || state == STATE_RUN ||
        state == STATE_KILL));

    a_free_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state == STATE_PAGES && u_ctx.free_sent_q[c]) == (in_free_queue[c] || requested) &&
        !(in_free_queue[c] && requested));
  end
`endif

  // Posts on their way to the match pipeline never hold a kill, and a slot is offered for
  // admission only two cycles after its last post has left.
  localparam logic [2:0] STATE_KILLING = 3'd3;

  logic [N_CTX-1:0] post_hold_q;
  logic [N_CTX-1:0] post_hold_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_hold_q  <= '0;
      post_hold_qq <= '0;
    end else begin
      post_hold_q  <= post_hold;
      post_hold_qq <= post_hold_q;
    end
  end

  a_no_offer_under_post :
  assert property (@(posedge clk) disable iff (!rst_n) !free_ctx_valid || !post_hold_qq[free_ctx]);

  for (genvar c = 0; c < N_CTX; c++) begin : g_kill
    a_kill_not_held_by_post :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(u_ctx.state_q[c] == STATE_KILLING && !u_ctx.kill_sent_q[c]) || kill_want[c]);
  end

  c_kill_with_post_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_uxp_kill_valid && post_hold[seq_uxp_kill_ctx]);

  // Invariants of the context table that make the properties above inductive
  localparam logic [2:0] STATE_FREE = 3'd0;
  localparam logic [2:0] STATE_NOTIFY = 3'd5;
  localparam logic [2:0] STATE_CPL = 3'd6;

  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    a_live_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_q[c] == ((u_ctx.state_q[c] != STATE_FREE) && (u_ctx.state_q[c] != STATE_NOTIFY)) &&
        live_q[c] == ctx_keys[c].valid);


    a_cpl_out_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cpl_out_q[c] || (u_ctx.state_q[c] == STATE_CPL && u_ctx.cpl_sent_q[c]));

    a_cpl_sent_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_ctx.cpl_sent_q[c] || u_ctx.state_q[c] == STATE_CPL || u_ctx.state_q[c] == STATE_FREE ||
        u_ctx.state_q[c] == STATE_NOTIFY);

    a_cpl_sent_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(u_ctx.state_q[c] == STATE_CPL && u_ctx.cpl_sent_q[c]) ||
        (cpl_out_q[c] != (u_ctx.cpl_req_q && u_ctx.cpl_req_ctx_q == ctx_id_t'(c))));
  end

  a_cpl_req :
  assert property (@(posedge clk) disable iff (!rst_n) !u_ctx.cpl_req_q ||
      (u_ctx.state_q[u_ctx.cpl_req_ctx_q] == STATE_CPL && u_ctx.cpl_sent_q[u_ctx.cpl_req_ctx_q]));

  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !free_ctx_valid || admit_last_q || !live_q[free_ctx]);

  // reachability
  c_reuse :
  cover property (@(posedge clk) disable iff (!rst_n) admit_valid && ended_q[free_ctx]);

  c_all_live :
  cover property (@(posedge clk) disable iff (!rst_n) live_q == '1 && cpl_done_valid);

endmodule
