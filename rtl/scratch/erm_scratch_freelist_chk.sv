// Page ownership and free-list assertions: every page is in the list or in one context's map
module erm_scratch_freelist_chk
  import erm_pkg::*;
(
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
    input logic    job_busy_q,
    input logic    job_alloc_q,
    input ctx_id_t job_ctx_q,
    input npages_t job_left_q,
    input npages_t free_pages,
    input logic    map_rsp_valid,
    input logic    free_valid,
    input logic    free_ready,
    input logic    free_last_q1,
    input logic    free_done_q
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
  assert property (free_pages == fifo_count - ((job_busy_q && job_alloc_q) ? job_left_q : '0));

  // ownership model
  int owner[N_PAGES];
  int free_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < N_PAGES; p++) owner[p] <= UNKNOWN;
    end else begin
      if (fifo_pop) begin
        if (owner[fifo_pop_page] != FREE) begin
          $error("scratch: page %0d popped while held by %0d", fifo_pop_page, owner[fifo_pop_page]);
        end
        owner[fifo_pop_page] <= int'(job_ctx_q);
      end
      if (fifo_push) begin
        if (init_busy_q ? (owner[fifo_push_page] != UNKNOWN) :
            (owner[fifo_push_page] != int'(job_ctx_q))) begin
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
  assert property (frees_open == int'(job_busy_q && !job_alloc_q) + int'(free_last_q1) +
                   int'(free_done_q));

endmodule
