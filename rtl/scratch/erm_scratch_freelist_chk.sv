// Page ownership and free-list assertions: every page is in the list or in one context's map
module erm_scratch_freelist_chk
  import erm_pkg::*;
#(
    // cycles an allocation may still run once its context shows the abort
    parameter int unsigned ALLOC_STOP_CYCLES = 2
) (
    input logic    clk,
    input logic    rst_n,
    input logic    init_busy_q,
    input logic    fifo_push,
    input logic    fifo_push_ready,
    input page_t   fifo_push_page,
    input logic    fifo_pop,
    input logic    fifo_pop_valid,
    input page_t   fifo_pop_page,
    input logic    [$clog2(N_PAGES+1)-1:0] fifo_count,
    input logic    alloc_busy_q,
    input ctx_id_t alloc_ctx_q,
    input npages_t alloc_left_q,
    input page_t   alloc_entry_q,
    input logic    free_busy_q,
    input ctx_id_t free_ctx_q,
    input page_t   free_entry_q,
    input npages_t free_pages,
    input logic    map_rsp_valid,
    input logic    free_valid,
    input logic    free_ready,
    input logic    free_last_q1,
    input logic    free_done_q,
    input logic    free_fire,
    input erm_page_req_t free,
    input logic    alloc_fire,
    input erm_page_req_t alloc,
    input logic    alloc_done_q,
    input npages_t alloc_done_pages_q,
    input logic    alloc_stop,
    input logic    free_step,
    input logic    free_last,
    input logic    init_done_q,
    input page_t   map_rsp_page,
    input logic    [N_CTX-1:0] ctx_aborting
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  localparam int FREE = -1;
  localparam int UNKNOWN = -2;

  // page FIFO
  no_overflow :
  assert property (fifo_push |-> fifo_push_ready);
  no_underflow :
  assert property (fifo_pop |-> fifo_pop_valid);
  init_and_free_apart :
  assert property (!(init_busy_q && map_rsp_valid));

  // the count shown to the sequencer is the list less the pages owed to a running allocation
  free_count_consistent :
  assert property (free_pages == fifo_count - (alloc_busy_q ? alloc_left_q : '0));

  // ownership model, with the context of the free read in flight
  int owner[N_PAGES];
  ctx_id_t read_ctx_q;
  int free_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < N_PAGES; p++) owner[p] <= UNKNOWN;
    end else begin
      if (fifo_pop) begin
        if (owner[fifo_pop_page] != FREE) begin
          $error("scratch: page %0d popped while held by %0d", fifo_pop_page, owner[fifo_pop_page]);
        end
        owner[fifo_pop_page] <= int'(alloc_ctx_q);
      end
      if (fifo_push) begin
        if (init_busy_q ? (owner[fifo_push_page] != UNKNOWN) :
            (owner[fifo_push_page] != int'(read_ctx_q))) begin
          $error("scratch: page %0d pushed back while held by %0d", fifo_push_page,
                 owner[fifo_push_page]);
        end
        owner[fifo_push_page] <= FREE;
      end
    end
  end

  always_comb begin
    free_seen = 0;
    for (int p = 0; p < N_PAGES; p++) begin
      if (owner[p] == FREE) free_seen++;
    end
  end

  list_matches_owners :
  assert property (free_seen == int'(fifo_count));

  // A free gives back exactly the pages its context holds, which after a stopped allocation are
  // fewer than it reserved.
  function automatic int held_by(int ctx);
    int held;
    held = 0;
    for (int p = 0; p < N_PAGES; p++) begin
      if (owner[p] == ctx) held++;
    end
    return held;
  endfunction

  free_of_held_pages :
  assert property (free_fire |-> int'(free.pages) == held_by(int'(free.ctx)))
  else
    $error(
        "scratch: free of %0d pages for context %0d, which holds %0d",
        free.pages,
        free.ctx,
        held_by(
            int'(free.ctx)
        )
    );

  // allocation of an aborting context
  logic    [N_CTX-1:0] aborting_q1;
  logic                aborted_job;
  int                  aborted_run;
  int                  popped;
  npages_t             asked;

  assign aborted_job = alloc_busy_q && ctx_aborting[alloc_ctx_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q1 <= '0;
      aborted_run <= 0;
      popped      <= 0;
      asked       <= '0;
    end else begin
      aborting_q1 <= ctx_aborting;
      aborted_run <= aborted_job ? aborted_run + 1 : 0;
      if (alloc_fire) begin
        popped <= 0;
        asked  <= alloc.pages;
      end else if (fifo_pop) begin
        popped <= popped + 1;
      end
    end
  end

  alloc_stops_at_abort :
  assert property (aborted_job |-> aborted_run < int'(ALLOC_STOP_CYCLES))
  else $error("scratch: allocation of aborting context %0d still runs", alloc_ctx_q);

  stop_only_at_own_abort :
  assert property (alloc_stop |-> aborting_q1[alloc_ctx_q]);

  free_runs_to_end :
  assert property ($fell(free_busy_q) |-> $past(free_step && free_last));

  pages_conserved :
  assert property (int'(free_pages) + (N_PAGES - free_seen) +
                   (alloc_busy_q ? int'(alloc_left_q) : 0) == N_PAGES);

  no_page_after_abort :
  assert property (fifo_pop |-> !aborting_q1[alloc_ctx_q])
  else $error("scratch: page mapped to context %0d after its abort", alloc_ctx_q);

  alloc_reports_mapped :
  assert property (alloc_done_q |-> int'(alloc_done_pages_q) == popped &&
                   alloc_done_pages_q <= asked)
  else
    $error(
        "scratch: allocation reports %0d pages, %0d mapped of %0d",
        alloc_done_pages_q,
        popped,
        asked
    );

  // Page-map entries hold the pages popped into them, which a free reads back in entry order.
  page_t map_shadow[N_CTX][N_PAGES];
  page_t read_expect_q;

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      map_shadow[alloc_ctx_q][alloc_entry_q] <= fifo_pop_page;
    end
    if (free_step) begin
      read_expect_q <= map_shadow[free_ctx_q][free_entry_q];
      read_ctx_q    <= free_ctx_q;
    end
  end

  free_reads_mapped_pages :
  assert property (map_rsp_valid |-> map_rsp_page == read_expect_q);

  alloc_stopped_cover :
  cover property (alloc_done_q && alloc_done_pages_q != asked && alloc_done_pages_q != '0);

  // every free taken gets a done of its own
  int frees_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frees_open <= 0;
    end else begin
      frees_open <= frees_open + int'(free_valid && free_ready) - int'(free_done_q);
    end
  end

  free_done_each :
  assert property (frees_open == int'(free_busy_q) + int'(free_last_q1) + int'(free_done_q));

  // A free never waits for an allocation: it is refused only while the free before it runs or
  // returns its last page, and no allocation takes the page map while a free runs.
  free_not_behind_alloc :
  assert property (free_valid && !free_ready && init_done_q |-> free_busy_q || free_last_q1)
  else $error("scratch: free of context %0d refused behind an allocation", free.ctx);
  alloc_paused_by_free :
  assert property (free_busy_q |-> !fifo_pop)
  else $error("scratch: allocation of context %0d took the page map from a free", alloc_ctx_q);

  alloc_paused_cover :
  cover property (alloc_busy_q && free_busy_q);

endmodule
