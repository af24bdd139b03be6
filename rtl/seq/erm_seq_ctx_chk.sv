// Assertions of the context table: no context given twice, pages back before reuse, destroy time
module erm_seq_ctx_chk
  import erm_pkg::*;
#(
    // a destroy ends within this many cycles of the later of its abort and its last DMA work
    parameter int unsigned DESTROY_BOUND_CYCLES = 512,
    // the destroy command, 64 aborts one a cycle and the kill flop, from the destroy budget
    parameter int unsigned KILL_STAGE_CYCLES = 16 + 64 + 2,
    // from the abort of a context that takes its pages to its kill state
    parameter int unsigned ALLOC_KILL_CYCLES = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      admit_valid,
    input ctx_id_t                   admit_ctx,
    input npages_t                   admit_pages,
    input logic          [N_CTX-1:0] is_free,
    input logic          [N_CTX-1:0] in_notice,
    input logic                      free_ctx_valid,
    input erm_ctx_key_t  [N_CTX-1:0] keys_q,
    input ctx_id_t                   alloc_accept_ctx,
    input logic                      alloc_skip_valid,
    input npages_t                   pages_q            [N_CTX],
    input logic                      alloc_done_valid,
    input ctx_id_t                   alloc_done_ctx,
    input logic                      scr_seq_alloc_done,
    input npages_t                   scr_seq_alloc_pages,
    input logic                      seq_scr_free_valid,
    input logic                      scr_seq_free_ready,
    input erm_page_req_t             seq_scr_free,
    input logic                      free_done_valid,
    input ctx_id_t                   free_done_ctx,
    input logic                      scr_seq_free_done,
    input logic                      cpl_done_valid,
    input ctx_id_t                   cpl_done_ctx,
    input logic          [  CTX_W:0] seq_regs_live_count,
    input logic          [N_CTX-1:0] ctx_abort,
    input logic          [N_CTX-1:0] dma_seq_ctx_busy,
    input logic          [N_CTX-1:0] kill_sent_q,
    input logic          [N_CTX-1:0] killed_q,
    input logic          [N_CTX-1:0] ctx_quiet,
    input logic          [N_CTX-1:0] post_hold,
    input logic          [N_CTX-1:0] in_kill,
    input logic          [N_CTX-1:0] kill_want,
    input logic          [N_CTX-1:0] free_want,
    input logic                      seq_uxp_kill_valid,
    input ctx_id_t                   seq_uxp_kill_ctx,
    input logic          [N_CTX-1:0] dead_q,
    input cq_id_t                    cq_q               [N_CTX],
    input logic          [ N_CQ-1:0] cq_seq_ready
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic free_fire;
  assign free_fire = seq_scr_free_valid && scr_seq_free_ready;

  // pages held and releases in flight, as the scratch manager sees them
  logic [N_CTX-1:0] pages_held_q;
  logic [N_CTX-1:0] free_sent_q;
  logic [N_CTX-1:0] ended_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pages_held_q <= '0;
      free_sent_q  <= '0;
      ended_q      <= '0;
    end else begin
      if (cpl_done_valid) begin
        ended_q[cpl_done_ctx] <= 1'b1;
      end
      if (alloc_done_valid && scr_seq_alloc_done) begin
        pages_held_q[alloc_done_ctx] <= 1'b1;
      end
      if (alloc_skip_valid) begin
        pages_held_q[alloc_accept_ctx] <= 1'b1;
      end
      if (free_done_valid && scr_seq_free_done) begin
        pages_held_q[free_done_ctx] <= 1'b0;
        free_sent_q[free_done_ctx]  <= 1'b0;
      end
      if (free_fire) begin
        free_sent_q[seq_scr_free.ctx] <= 1'b1;
      end
    end
  end

  // The free context is registered, so it is stale in the cycle after an
  // admission. Admission never runs two cycles in a row, which the proof assumes.
  a_admit_apart :
  assert property (admit_valid |=> !admit_valid);

  a_admit_free_ctx :
  assert property (admit_valid |-> free_ctx_valid && is_free[admit_ctx] && !keys_q[admit_ctx].valid);

  // a slot with dead work left is not admitted, so its tag cannot come round under that work
  a_admit_no_dead_work :
  assert property (admit_valid |-> !dead_q[admit_ctx])
  else $error("seq admission: context slot %0d admitted with dead work left", admit_ctx);

  a_key_while_live :
  assert property (cpl_done_valid |-> keys_q[cpl_done_ctx].valid);

  // a context that only owes abort packets is not live
  a_live_count :
  assert property (1'b1 |=> seq_regs_live_count == (CTX_W + 1)'(N_CTX - $countones(
      $past(is_free | in_notice)
  )));

  // pages, never 0 because a collective takes at least two chunk buffers
  a_some_pages :
  assert property (admit_valid |-> admit_pages != '0);

  a_free_holds_pages :
  assert property (free_fire |-> pages_held_q[seq_scr_free.ctx] && !free_sent_q[seq_scr_free.ctx]);

  // a release gives back the pages that the allocation reported, not the reservation, and none
  // for a request that was withdrawn
  npages_t mapped_q[N_CTX];

  always_ff @(posedge clk) begin
    if (alloc_done_valid && scr_seq_alloc_done) begin
      mapped_q[alloc_done_ctx] <= scr_seq_alloc_pages;
    end
    if (alloc_skip_valid) begin
      mapped_q[alloc_accept_ctx] <= '0;
    end
  end

  a_free_mapped_pages :
  assert property (free_fire |-> seq_scr_free.pages == mapped_q[seq_scr_free.ctx])
  else
    $error(
        "seq pages: context %0d frees %0d pages, %0d mapped",
        seq_scr_free.ctx,
        seq_scr_free.pages,
        mapped_q[seq_scr_free.ctx]
    );

  a_pages_back_before_reuse :
  assert property (cpl_done_valid |-> !pages_held_q[cpl_done_ctx] && !free_sent_q[cpl_done_ctx]);

  c_reuse :
  cover property (admit_valid && ended_q[admit_ctx]);

  // posts on their way to the match pipeline
  c_kill_with_post_queued :
  cover property (seq_uxp_kill_valid && post_hold[seq_uxp_kill_ctx]);

  c_free_with_post_queued :
  cover property ((is_free & post_hold) != '0);

  // Destroy time of every aborted context: from the later of its abort and the
  // fall of its DMA busy bit to its completion, which follows its pages back.
  // Cycles that the completion waits for room in its queue do not count.
  localparam int unsigned DESTROY_W = $clog2(DESTROY_BOUND_CYCLES) + 2;

  for (genvar c = 0; c < N_CTX; c++) begin : g_destroy
    logic [DESTROY_W-1:0] time_q;
    logic running_q;
    logic finished_q;
    logic pages_back_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        time_q       <= '0;
        running_q    <= 1'b0;
        finished_q   <= 1'b0;
        pages_back_q <= 1'b0;
      end else if (admit_valid && (admit_ctx == ctx_id_t'(c))) begin
        time_q       <= '0;
        running_q    <= 1'b0;
        finished_q   <= 1'b0;
        pages_back_q <= 1'b0;
      end else begin
        if (ctx_abort[c] && !finished_q) begin
          running_q <= 1'b1;
        end
        if (cpl_done_valid && (cpl_done_ctx == ctx_id_t'(c))) begin
          running_q  <= 1'b0;
          finished_q <= 1'b1;
        end
        if (free_done_valid && scr_seq_free_done && (free_done_ctx == ctx_id_t'(c))) begin
          pages_back_q <= 1'b1;
        end
        if (dma_seq_ctx_busy[c] || !running_q) begin
          time_q <= '0;
        end else if (!(pages_back_q && !cq_seq_ready[cq_q[c]]) && (time_q != '1)) begin
          time_q <= time_q + 1'b1;
        end
      end
    end

    // What the context waited for in each cycle of its destroy time, named by the message
    logic [DESTROY_W-1:0] kill_wait_q;
    logic [DESTROY_W-1:0] state_wait_q;
    logic [DESTROY_W-1:0] killed_wait_q;
    logic [DESTROY_W-1:0] quiet_wait_q;
    logic [DESTROY_W-1:0] dma_wait_q;
    logic [DESTROY_W-1:0] free_wait_q;
    logic [DESTROY_W-1:0] cpl_wait_q;
    logic                 free_asked_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kill_wait_q   <= '0;
        state_wait_q  <= '0;
        killed_wait_q <= '0;
        quiet_wait_q  <= '0;
        dma_wait_q    <= '0;
        free_wait_q   <= '0;
        cpl_wait_q    <= '0;
        free_asked_q  <= 1'b0;
      end else if (!running_q) begin
        state_wait_q  <= '0;
        kill_wait_q   <= '0;
        killed_wait_q <= '0;
        quiet_wait_q  <= '0;
        dma_wait_q    <= '0;
        free_wait_q   <= '0;
        cpl_wait_q    <= '0;
        free_asked_q  <= 1'b0;
      end else begin
        if (free_fire && (seq_scr_free.ctx == ctx_id_t'(c))) begin
          free_asked_q <= 1'b1;
        end
        if (!kill_sent_q[c] && !kill_want[c]) begin
          // not yet in its kill state, for example still taking its pages at admission
          if (state_wait_q != '1) begin
            state_wait_q <= state_wait_q + 1'b1;
          end
        end else if (!kill_sent_q[c] && (kill_wait_q != '1)) begin
          kill_wait_q <= kill_wait_q + 1'b1;
        end
        if (!killed_q[c] && (killed_wait_q != '1)) begin
          killed_wait_q <= killed_wait_q + 1'b1;
        end
        if (!ctx_quiet[c] && (quiet_wait_q != '1)) begin
          quiet_wait_q <= quiet_wait_q + 1'b1;
        end
        if (dma_seq_ctx_busy[c] && (dma_wait_q != '1)) begin
          dma_wait_q <= dma_wait_q + 1'b1;
        end
        if (free_asked_q && !pages_back_q && (free_wait_q != '1)) begin
          free_wait_q <= free_wait_q + 1'b1;
        end
        if (pages_back_q && cq_seq_ready[cq_q[c]] && (cpl_wait_q != '1)) begin
          cpl_wait_q <= cpl_wait_q + 1'b1;
        end
      end
    end

    a_destroy_bound :
    assert property (time_q <= DESTROY_W'(DESTROY_BOUND_CYCLES))
    else
      $error(
          "seq destroy: context %0d over %0d cycles, waited for kill %0d, match pipeline %0d, own queues %0d, dma busy %0d, page free %0d, completion %0d",
          c,
          DESTROY_BOUND_CYCLES,
          kill_wait_q,
          killed_wait_q,
          quiet_wait_q,
          dma_wait_q,
          free_wait_q,
          cpl_wait_q
      );

    a_kill_stage :
    assert property (running_q && !kill_sent_q[c] |-> kill_wait_q <= DESTROY_W'(KILL_STAGE_CYCLES))
    else
      $error(
          "seq kill stage: context %0d kill not sent %0d cycles after its abort, %0d more before its kill state",
          c,
          kill_wait_q,
          state_wait_q
      );

    // A post on its way to the match pipeline never holds the kill back, so the kill stage above
    // also covers the cycles in which posts of the context are still queued.
    a_kill_not_held_by_post :
    assert property (in_kill[c] && !kill_sent_q[c] |-> kill_want[c])
    else $error("seq kill: context %0d in its kill state without a kill wanted", c);
  end

  // An aborted context reaches its kill state within a few cycles of its abort, whether its page
  // request still waited in admission or its allocation ran. The count starts in the cycle the
  // key shows the abort, which is also the cycle scratch sees it.
  // A context whose last pair finishes in the cycle of its abort goes on to free its pages
  // without a kill, which the destroy bound above covers, so it is left out here.
  for (genvar c = 0; c < N_CTX; c++) begin : g_alloc_abort
    logic                 before_kill;
    logic                 unkilled_q;
    logic [DESTROY_W-1:0] alloc_wait_q;

    assign before_kill = ctx_abort[c] && !kill_sent_q[c] && !kill_want[c] && !post_hold[c] &&
        !free_want[c] && !unkilled_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unkilled_q <= 1'b0;
      end else if (admit_valid && (admit_ctx == ctx_id_t'(c))) begin
        unkilled_q <= 1'b0;
      end else if (free_want[c] && !kill_sent_q[c]) begin
        unkilled_q <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        alloc_wait_q <= '0;
      end else if (!before_kill) begin
        alloc_wait_q <= '0;
      end else if (alloc_wait_q != '1) begin
        alloc_wait_q <= alloc_wait_q + 1'b1;
      end
    end

    a_alloc_abort_kill :
    assert property (alloc_wait_q <= DESTROY_W'(ALLOC_KILL_CYCLES))
    else
      $error(
          "seq allocation: context %0d not in its kill state %0d cycles after its abort",
          c,
          alloc_wait_q
      );
  end

  // the page count of a done pulse goes to the context at the head of the allocation queue
  a_alloc_pages_kept :
  assert property (alloc_done_valid && scr_seq_alloc_done |=> pages_q[$past(
      alloc_done_ctx
  )] == $past(
      scr_seq_alloc_pages
  ));

  a_skip_no_pages :
  assert property (alloc_skip_valid |=> pages_q[$past(alloc_accept_ctx)] == '0);

endmodule
