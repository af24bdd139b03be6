// Free-page list and the allocation and free jobs that move pages between it and the page map.
// After reset the list is filled with pages 0 to 255, one a cycle. An allocation pops one page a
// cycle into page-map entries 0 to n-1 of its context, and a free reads those entries back and
// pushes them. One allocation and one free may be open together, and the free always has the
// page map first, so the allocation pauses while a free runs and a free never waits for one.
// An allocation whose context aborts stops early, paused or not, and reports the pages it mapped,
// which are the ones its free will ask for.
module erm_scratch_freelist
  import erm_pkg::*;
#(
    localparam int unsigned MAP_INDEX_W = CTX_W + LINE_W - PAGE_OFF_W
) (
    input logic clk,
    input logic rst_n,

    // sequencer
    input  logic          alloc_valid,
    output logic          alloc_ready,
    input  erm_page_req_t alloc,
    output logic          alloc_done,
    output npages_t       alloc_done_pages,
    input  logic          free_valid,
    output logic          free_ready,
    input  erm_page_req_t free,
    output logic          free_done,
    output npages_t       free_pages,
    output logic          init_done,

    // abort flags of the context keys
    input logic [N_CTX-1:0] ctx_aborting,

    // page map port
    output logic                    map_valid,
    output logic                    map_write,
    output logic  [MAP_INDEX_W-1:0] map_index,
    output page_t                   map_wdata,
    input  logic                    map_grant,
    input  logic                    map_rsp_valid,
    input  page_t                   map_rsp_page,

    // context whose translations must be dropped
    output logic    inv_valid,
    output ctx_id_t inv_ctx
);

  localparam int unsigned COUNT_W = $clog2(N_PAGES + 1);

  // reset fill
  logic  init_busy_q;
  logic  init_done_q;
  page_t init_page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_done_q <= 1'b0;
      init_page_q <= '0;
    end else if (init_busy_q) begin
      init_page_q <= init_page_q + 1'b1;
      if (init_page_q == page_t'(N_PAGES - 1)) begin
        init_busy_q <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

  // page FIFO
  logic                fifo_push;
  page_t               fifo_push_page;
  logic                fifo_pop;
  logic                fifo_pop_valid;
  page_t               fifo_pop_page;

  // The list holds every page, so it cannot overflow. Its ready and count are left to the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                fifo_push_ready;
  logic  [COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fifo_push = init_busy_q || map_rsp_valid;
  assign fifo_push_page = init_busy_q ? init_page_q : map_rsp_page;

  erm_fifo #(
      .data_t(page_t),
      .DEPTH (N_PAGES)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_push),
      .push_ready(fifo_push_ready),
      .push_data (fifo_push_page),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop),
      .pop_data  (fifo_pop_page),
      .fill_count(fifo_count)
  );

  // allocation job
  logic    alloc_busy_q;
  ctx_id_t alloc_ctx_q;
  npages_t alloc_left_q;
  page_t   alloc_entry_q;
  logic    alloc_abort_q;
  logic    alloc_done_q;
  npages_t alloc_done_pages_q;
  logic    alloc_fire;
  logic    alloc_step;
  logic    alloc_last;
  logic    alloc_stop;
  ctx_id_t abort_ctx;

  // free job
  logic    free_busy_q;
  ctx_id_t free_ctx_q;
  npages_t free_left_q;
  page_t   free_entry_q;
  logic    free_last_q1;
  logic    free_done_q;
  logic    free_fire;
  logic    free_step;
  logic    free_last;

  // A free waits out the cycle the last page of the one before comes back, because a 0-page free
  // taken then would share its done pulse.
  assign free_ready  = init_done_q && !free_busy_q && !free_last_q1;
  assign alloc_ready = init_done_q && !alloc_busy_q;
  assign free_fire   = free_valid && free_ready;
  assign alloc_fire  = alloc_valid && alloc_ready;
  assign free_step   = free_busy_q && map_grant;
  assign alloc_step  = !free_busy_q && alloc_busy_q && map_grant;
  assign free_last   = free_left_q == npages_t'(1);
  assign alloc_last  = alloc_left_q == npages_t'(1);

  // The abort reaches the allocation through alloc_abort_q, so the page map request sees only a
  // flop. A page mapped in the cycle the key first shows the abort still counts, and none follows
  // it. A paused allocation stops in the same way.
  assign abort_ctx   = alloc_busy_q ? alloc_ctx_q : alloc.ctx;
  assign alloc_stop  = alloc_busy_q && alloc_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_busy_q  <= 1'b0;
      alloc_ctx_q   <= '0;
      alloc_left_q  <= '0;
      alloc_entry_q <= '0;
      alloc_abort_q <= 1'b0;
      alloc_done_q  <= 1'b0;
    end else begin
      alloc_abort_q <= ctx_aborting[abort_ctx];
      alloc_done_q  <= (alloc_fire && (alloc.pages == '0)) || (alloc_step && alloc_last) ||
          alloc_stop;

      if (alloc_fire) begin
        alloc_busy_q  <= alloc.pages != '0;
        alloc_ctx_q   <= alloc.ctx;
        alloc_left_q  <= alloc.pages;
        alloc_entry_q <= '0;
      end else if (alloc_stop) begin
        alloc_busy_q <= 1'b0;
      end else if (alloc_step) begin
        alloc_busy_q  <= !alloc_last;
        alloc_left_q  <= alloc_left_q - 1'b1;
        alloc_entry_q <= alloc_entry_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_busy_q  <= 1'b0;
      free_ctx_q   <= '0;
      free_left_q  <= '0;
      free_entry_q <= '0;
      free_last_q1 <= 1'b0;
      free_done_q  <= 1'b0;
    end else begin
      free_done_q  <= (free_fire && (free.pages == '0)) || (map_rsp_valid && free_last_q1);
      free_last_q1 <= free_step && free_last;

      if (free_fire) begin
        free_busy_q  <= free.pages != '0;
        free_ctx_q   <= free.ctx;
        free_left_q  <= free.pages;
        free_entry_q <= '0;
      end else if (free_step) begin
        free_busy_q  <= !free_last;
        free_left_q  <= free_left_q - 1'b1;
        free_entry_q <= free_entry_q + 1'b1;
      end
    end
  end

  // pages mapped by the allocation that ends
  always_ff @(posedge clk) begin
    if (alloc_fire || alloc_stop || alloc_step) begin
      alloc_done_pages_q <= alloc_fire ? '0 : npages_t'(alloc_entry_q) + npages_t'(alloc_step);
    end
  end

  // page map request, the free first
  assign map_valid = free_busy_q || (alloc_busy_q && !alloc_stop && fifo_pop_valid);
  assign map_write = !free_busy_q;
  assign map_index = free_busy_q ? {free_ctx_q, free_entry_q} : {alloc_ctx_q, alloc_entry_q};
  assign map_wdata = fifo_pop_page;
  assign fifo_pop = alloc_step;
  assign alloc_done = alloc_done_q;
  assign alloc_done_pages = alloc_done_pages_q;
  assign free_done = free_done_q;
  assign inv_valid = alloc_busy_q;
  assign inv_ctx = alloc_ctx_q;

  // free count seen by the sequencer, which gets back the pages a stopped allocation left
  npages_t free_pages_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pages_q <= '0;
    end else if (fifo_push || alloc_fire || alloc_stop) begin
      free_pages_q <= free_pages_q + npages_t'(fifo_push) - (alloc_fire ? alloc.pages : '0) +
          (alloc_stop ? alloc_left_q : '0);
    end
  end

  assign free_pages = free_pages_q;

endmodule
