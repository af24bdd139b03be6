// Proof harness for the scratch free list and page map: page ownership
module erm_scratch_pages_prop
  import erm_pkg::*;
#(
    localparam int unsigned MAP_INDEX_W = CTX_W + LINE_W - PAGE_OFF_W,
    localparam int unsigned COUNT_W = $clog2(N_PAGES + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      alloc_valid,
    input erm_page_req_t             alloc,
    input logic          [N_CTX-1:0] ctx_aborting,
    input logic                      free_valid,
    input erm_page_req_t             free,
    input logic                      rd_valid,
    input erm_scr_addr_t             rd_addr,
    input logic                      wr_valid,
    input erm_scr_addr_t             wr_addr
);

  typedef enum logic [1:0] {
    CTX_IDLE,
    CTX_ALLOCATING,
    CTX_HELD,
    CTX_FREEING
  } ctx_state_e;

  // translations are only there to take the page map port
  // verilator lint_off UNUSEDSIGNAL
  logic                      rd_hit;
  page_t                     rd_ppage;
  page_t                     wr_ppage_s1;
  // verilator lint_on UNUSEDSIGNAL

  logic                      alloc_ready;
  logic                      alloc_done;
  npages_t                   alloc_done_pages;
  logic                      free_ready;
  logic                      free_done;
  npages_t                   free_pages;
  logic                      init_done;
  logic                      map_valid;
  logic                      map_write;
  logic    [MAP_INDEX_W-1:0] map_index;
  page_t                     map_wdata;
  logic                      map_grant;
  logic                      map_rsp_valid;
  page_t                     map_rsp_page;
  logic                      inv_valid;
  ctx_id_t                   inv_ctx;

  erm_scratch_freelist u_freelist (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_ready     (alloc_ready),
      .alloc           (alloc),
      .alloc_done      (alloc_done),
      .alloc_done_pages(alloc_done_pages),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free            (free),
      .free_done       (free_done),
      .free_pages      (free_pages),
      .init_done       (init_done),
      .ctx_aborting    (ctx_aborting),
      .map_valid       (map_valid),
      .map_write       (map_write),
      .map_index       (map_index),
      .map_wdata       (map_wdata),
      .map_grant       (map_grant),
      .map_rsp_valid   (map_rsp_valid),
      .map_rsp_page    (map_rsp_page),
      .inv_valid       (inv_valid),
      .inv_ctx         (inv_ctx)
  );

  erm_scratch_xlate #(
      .READERS(1)
  ) u_xlate (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (rd_valid),
      .rd_addr      (rd_addr),
      .rd_hit       (rd_hit),
      .rd_ppage     (rd_ppage),
      .hint_valid   (1'b0),
      .hint_addr    ('0),
      .wr_valid     (wr_valid),
      .wr_addr      (wr_addr),
      .wr_ppage_s1  (wr_ppage_s1),
      .job_valid    (map_valid),
      .job_write    (map_write),
      .job_index    (map_index),
      .job_wdata    (map_wdata),
      .job_grant    (map_grant),
      .job_rsp_valid(map_rsp_valid),
      .job_rsp_page (map_rsp_page),
      .inv_valid    (inv_valid),
      .inv_ctx      (inv_ctx)
  );

  // The proof starts from this flag's initial value, and disable iff samples
  // the asynchronous reset of the design.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // NO_TRANSLATIONS leaves the page map port to the free list alone
`ifdef NO_TRANSLATIONS
  always_comb assume (!rd_valid && !wr_valid);
`endif

  logic alloc_fire;
  logic free_fire;
  logic pop;
  logic read_step;
  assign alloc_fire = alloc_valid && alloc_ready;
  assign free_fire  = free_valid && free_ready;
  assign pop        = map_valid && map_write && map_grant;
  assign read_step  = map_valid && !map_write && map_grant;

  // Requests hold until taken, but the sequencer may withdraw an allocation whose context
  // aborts. The abort flags are left free.
  logic          alloc_wait_q;
  logic          free_wait_q;
  erm_page_req_t alloc_held_q;
  erm_page_req_t free_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_wait_q <= 1'b0;
      free_wait_q  <= 1'b0;
    end else begin
      alloc_wait_q <= alloc_valid && !alloc_ready;
      free_wait_q  <= free_valid && !free_ready;
    end
  end

  always_ff @(posedge clk) begin
    alloc_held_q <= alloc;
    free_held_q  <= free;
  end

  always_comb begin
    if (rst_n && alloc_wait_q) assume (!alloc_valid || alloc == alloc_held_q);
    if (rst_n && free_wait_q) assume (free_valid && free == free_held_q);
  end

  // The list is filled with every page before the first request is taken, so
  // the shadow starts with all pages free.
  logic       [N_PAGES-1:0] in_list_q;
  ctx_id_t    [N_PAGES-1:0] owner_q;
  ctx_state_e [  N_CTX-1:0] ctx_state_q;
  npages_t    [  N_CTX-1:0] held_q;
  npages_t                  reserve_q;
  ctx_id_t                  read_ctx_q;
  logic       [  N_CTX-1:0] aborting_q1;

  // open jobs in order of acceptance, at most two of each kind
  ctx_id_t    [        1:0] alloc_open_q;
  logic       [        1:0] alloc_open_count_q;
  ctx_id_t    [        1:0] free_open_q;
  logic       [        1:0] free_open_count_q;
  logic       [        1:0] alloc_idle_q;
  logic       [        1:0] free_idle_q;

  // Sequencer contract. Every collective takes at least two chunk buffers
  // (window 2 to 32), so the sequencer never asks for 0 pages. ANY_PAGES drops
  // that rule to check the unit's own interface, where 0 is allowed.
  always_comb begin
    if (rst_n && alloc_valid) begin
      assume (ctx_state_q[alloc.ctx] == CTX_IDLE);
`ifndef ANY_PAGES
      assume (alloc.pages != '0);
`endif
      assume (alloc.pages <= free_pages);
      assume (!(free_valid && free.ctx == alloc.ctx));
    end
    if (rst_n && free_valid) begin
      assume (ctx_state_q[free.ctx] == CTX_HELD);
      assume (free.pages == held_q[free.ctx]);
    end
  end

  ctx_id_t pop_ctx;
  assign pop_ctx = map_index[MAP_INDEX_W-1-:CTX_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_list_q          <= '1;
      reserve_q          <= '0;
      aborting_q1        <= '0;
      alloc_open_count_q <= '0;
      free_open_count_q  <= '0;
      alloc_idle_q       <= '0;
      free_idle_q        <= '0;
      for (int c = 0; c < N_CTX; c++) begin
        ctx_state_q[c] <= CTX_IDLE;
        held_q[c]      <= '0;
      end
    end else begin
      if (pop) begin
        in_list_q[map_wdata] <= 1'b0;
        owner_q[map_wdata]   <= pop_ctx;
      end
      if (map_rsp_valid) begin
        in_list_q[map_rsp_page] <= 1'b1;
      end
      reserve_q <= reserve_q + (alloc_fire ? alloc.pages : '0) - npages_t'(pop) -
          (u_freelist.alloc_stop ? u_freelist.alloc_left_q : '0);
      aborting_q1 <= ctx_aborting;
      if (u_freelist.alloc_stop) begin
        held_q[u_freelist.alloc_ctx_q] <= npages_t'(u_freelist.alloc_entry_q);
      end

      // allocations
      if (alloc_done) begin
        ctx_state_q[alloc_open_q[0]] <= CTX_HELD;
        alloc_open_q[0] <= alloc_open_q[1];
      end
      if (alloc_fire) begin
        ctx_state_q[alloc.ctx] <= CTX_ALLOCATING;
        held_q[alloc.ctx] <= alloc.pages;
        alloc_open_q[alloc_open_count_q-2'(alloc_done)] <= alloc.ctx;
      end
      alloc_open_count_q <= alloc_open_count_q + 2'(alloc_fire) - 2'(alloc_done);

      // frees
      if (free_done) begin
        ctx_state_q[free_open_q[0]] <= CTX_IDLE;
        free_open_q[0] <= free_open_q[1];
      end
      if (free_fire) begin
        ctx_state_q[free.ctx] <= CTX_FREEING;
        free_open_q[free_open_count_q-2'(free_done)] <= free.ctx;
      end
      free_open_count_q <= free_open_count_q + 2'(free_fire) - 2'(free_done);

      // cycles a job is open while the unit takes new requests
      alloc_idle_q <= (alloc_ready && alloc_open_count_q != '0 && !alloc_done) ?
          alloc_idle_q + 1'b1 : '0;
      free_idle_q <= (free_ready && free_open_count_q != '0 && !free_done) ?
          free_idle_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_step) begin
      read_ctx_q <= pop_ctx;
    end
  end

  // shadow counts
  logic [COUNT_W-1:0] list_count;
  logic [COUNT_W-1:0] alloc_owned;
  logic [COUNT_W-1:0] free_owned;

  // pages held by the contexts whose allocation or free reports done
  always_comb begin
    list_count  = '0;
    alloc_owned = '0;
    free_owned  = '0;
    for (int p = 0; p < N_PAGES; p++) begin
      list_count  = list_count + COUNT_W'(in_list_q[p]);
      alloc_owned = alloc_owned + COUNT_W'(!in_list_q[p] && owner_q[p] == alloc_open_q[0]);
      free_owned  = free_owned + COUNT_W'(!in_list_q[p] && owner_q[p] == free_open_q[0]);
    end
  end

  logic freed_once_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_once_q <= 1'b0;
    end else if (free_done) begin
      freed_once_q <= 1'b1;
    end
  end

  // ownership
  a_pop_free_page :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || in_list_q[map_wdata]);

  a_pop_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || reserve_q != '0);

  a_push_owned_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      !map_rsp_valid || (!in_list_q[map_rsp_page] && owner_q[map_rsp_page] == read_ctx_q));

  a_alloc_done_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_done || (alloc_open_count_q != '0 &&
      alloc_owned == COUNT_W'(held_q[alloc_open_q[0]]) &&
      alloc_done_pages == held_q[alloc_open_q[0]]));

  // counts
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done || free_pages == npages_t'(list_count) - reserve_q);

  // no done is lost
  a_alloc_done_comes :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_idle_q < 2'd3);

  a_free_done_comes :
  assert property (@(posedge clk) disable iff (!rst_n) free_idle_q < 2'd3);

  // Induction invariants. Every page outside the list sits in exactly one live
  // page-map entry of its owner, or is on its way back from the map. The
  // list's FIFO holds exactly the pages in the list, once each. The job, its
  // done pulses and the free count agree with the harness's open jobs.
  localparam int unsigned ENTRIES_PER_CTX = 1 << (MAP_INDEX_W - CTX_W);

  logic                  inv_list;
  logic                  inv_map;
  logic    [COUNT_W-1:0] live_count;
  logic    [COUNT_W-1:0] out_count;
  logic    [N_PAGES-1:0] claimed;
  logic    [COUNT_W-1:0] fifo_count;
  page_t                 in_flight;
  logic                  alloc_busy;
  ctx_id_t               alloc_ctx;
  npages_t               alloc_left;
  npages_t               alloc_entry;
  logic                  free_busy;
  ctx_id_t               free_ctx;
  npages_t               free_left;
  npages_t               free_entry;
  logic                  init_busy;
  logic                  alloc_stop;

  assign fifo_count = COUNT_W'(u_freelist.u_fifo.count_q);
  assign in_flight  = u_xlate.u_map.rsp_rdata;
  assign alloc_busy  = u_freelist.alloc_busy_q;
  assign alloc_ctx   = u_freelist.alloc_ctx_q;
  assign alloc_left  = u_freelist.alloc_left_q;
  assign alloc_entry = npages_t'(u_freelist.alloc_entry_q);
  assign free_busy   = u_freelist.free_busy_q;
  assign free_ctx    = u_freelist.free_ctx_q;
  assign free_left   = u_freelist.free_left_q;
  assign free_entry  = npages_t'(u_freelist.free_entry_q);
  assign init_busy   = u_freelist.init_busy_q;
  assign alloc_stop  = u_freelist.alloc_stop;

  always_comb begin
    // live page-map entries
    inv_map = 1'b1;
    claimed = '0;
    live_count = '0;
    for (int c = 0; c < N_CTX; c++) begin
      for (int e = 0; e < ENTRIES_PER_CTX; e++) begin
        logic  live;
        page_t page;
        page = u_xlate.u_map.g_flops.mem_q[{ctx_id_t'(c), (MAP_INDEX_W-CTX_W)'(e)}];
        unique case (ctx_state_q[c])
          CTX_HELD: live = npages_t'(e) < held_q[c];
          CTX_ALLOCATING:
          live = (alloc_busy && alloc_ctx == ctx_id_t'(c)) ? npages_t'(e) < alloc_entry :
              npages_t'(e) < held_q[c];
          CTX_FREEING:
          live = free_busy && free_ctx == ctx_id_t'(c) && npages_t'(e) >= free_entry &&
              npages_t'(e) < held_q[c];
          default: live = 1'b0;
        endcase
        if (live) begin
          if (in_list_q[page] || owner_q[page] != ctx_id_t'(c) || claimed[page]) begin
            inv_map = 1'b0;
          end
          claimed[page] = 1'b1;
          live_count = live_count + 1'b1;
        end
      end
    end
    if (u_xlate.map_job_q1) begin
      if (in_list_q[in_flight] || owner_q[in_flight] != read_ctx_q || claimed[in_flight]) begin
        inv_map = 1'b0;
      end
      claimed[in_flight] = 1'b1;
      live_count = live_count + 1'b1;
    end
    out_count = COUNT_W'(N_PAGES) - list_count;
    if (out_count != live_count) begin
      inv_map = 1'b0;
    end

    // the list's FIFO
    inv_list = (32'(u_freelist.u_fifo.count_q) <= N_PAGES) &&
        (u_freelist.u_fifo.wr_ptr_q == PAGE_W'(u_freelist.u_fifo.rd_ptr_q +
        PAGE_W'(u_freelist.u_fifo.count_q)));
    if (init_busy) begin
      inv_list = inv_list && u_freelist.u_fifo.rd_ptr_q == '0 &&
          fifo_count == COUNT_W'(u_freelist.init_page_q) && in_list_q == '1;
      for (int k = 0; k < N_PAGES; k++) begin
        if (COUNT_W'(k) < fifo_count && u_freelist.u_fifo.mem_q[k] != page_t'(k)) begin
          inv_list = 1'b0;
        end
      end
    end else begin
      logic [N_PAGES-1:0] listed;
      listed = '0;
      for (int k = 0; k < N_PAGES; k++) begin
        page_t page;
        page = u_freelist.u_fifo.mem_q[PAGE_W'(u_freelist.u_fifo.rd_ptr_q+PAGE_W'(k))];
        if (COUNT_W'(k) < fifo_count) begin
          if (!in_list_q[page] || listed[page]) begin
            inv_list = 1'b0;
          end
          listed[page] = 1'b1;
        end
      end
      inv_list = inv_list && fifo_count == list_count;
    end
  end

  a_inv_map :
  assert property (@(posedge clk) disable iff (!rst_n) inv_map);

  a_inv_list :
  assert property (@(posedge clk) disable iff (!rst_n) inv_list);

  a_inv_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy == !u_freelist.init_done_q && (!init_busy || (!alloc_busy && !free_busy &&
      !u_freelist.alloc_done_q && !u_freelist.free_done_q && !u_freelist.free_last_q1 &&
      !u_xlate.map_job_q1 && alloc_open_count_q == '0 && free_open_count_q == '0)));

  a_inv_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_q == (alloc_busy ? alloc_left : '0) &&
      u_freelist.free_pages_q == npages_t'(fifo_count) - reserve_q);

  a_inv_alloc_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(alloc_open_count_q) == 32'(alloc_busy) + 32'(u_freelist.alloc_done_q) &&
      (!alloc_busy || (ctx_state_q[alloc_ctx] == CTX_ALLOCATING &&
      alloc_open_q[alloc_open_count_q-1'b1] == alloc_ctx && alloc_left != '0 &&
      32'(alloc_entry) + 32'(alloc_left) == 32'(held_q[alloc_ctx]))) &&
      (!u_freelist.alloc_done_q || (ctx_state_q[alloc_open_q[0]] == CTX_ALLOCATING &&
      !(alloc_busy && alloc_ctx == alloc_open_q[0]))));

  a_inv_free_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_open_count_q) == 32'(free_busy) + 32'(u_freelist.free_last_q1) +
      32'(u_freelist.free_done_q) &&
      !(u_freelist.free_last_q1 && u_freelist.free_done_q) &&
      (!free_busy || (ctx_state_q[free_ctx] == CTX_FREEING &&
      free_open_q[free_open_count_q-1'b1] == free_ctx && free_left != '0 &&
      32'(free_entry) + 32'(free_left) == 32'(held_q[free_ctx]))) &&
      (!(u_freelist.free_last_q1 || u_freelist.free_done_q) ||
      (ctx_state_q[free_open_q[0]] == CTX_FREEING &&
      !(free_busy && free_ctx == free_open_q[0]))));

  a_inv_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_xlate.map_job_q1 || (u_freelist.free_last_q1 ? (!free_busy &&
      read_ctx_q == free_open_q[0]) : (free_busy && read_ctx_q == free_ctx)));

  a_inv_last_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_freelist.free_last_q1 || u_xlate.map_job_q1);

  for (genvar c = 0; c < N_CTX; c++) begin : g_inv_ctx
    logic alloc_open;
    logic free_open;
    assign alloc_open = (alloc_open_count_q != '0 && alloc_open_q[0] == ctx_id_t'(c)) ||
        (alloc_open_count_q == 2'd2 && alloc_open_q[1] == ctx_id_t'(c));
    assign free_open = (free_open_count_q != '0 && free_open_q[0] == ctx_id_t'(c)) ||
        (free_open_count_q == 2'd2 && free_open_q[1] == ctx_id_t'(c));

    a_inv_ctx :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(held_q[c]) <= ENTRIES_PER_CTX &&
        (ctx_state_q[c] == CTX_ALLOCATING) == alloc_open &&
        (ctx_state_q[c] == CTX_FREEING) == free_open);
  end

  a_inv_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_open_count_q <= 2'd2 && free_open_count_q <= 2'd2 &&
      !(alloc_open_count_q == 2'd2 && alloc_open_q[0] == alloc_open_q[1]) &&
      !(free_open_count_q == 2'd2 && free_open_q[0] == free_open_q[1]));

  a_inv_idle :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_idle_q == '0 && free_idle_q == '0);


  // An allocation stops in the cycle after its context's flag is seen, and only then, and maps
  // no page in that cycle.
  a_stop_own_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_busy || u_freelist.alloc_abort_q == aborting_q1[alloc_ctx]);

  a_no_pop_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || !aborting_q1[pop_ctx]);

  a_stop_at_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(alloc_busy && aborting_q1[alloc_ctx]) || alloc_stop);

  a_free_done_all_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      !free_done || (free_open_count_q != '0 && free_owned == '0));

  // A free never waits for an allocation, and an allocation maps no page while a free runs.
  a_free_not_behind_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(free_valid && !free_ready && init_done) || free_busy || u_freelist.free_last_q1);

  a_alloc_paused_by_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(free_busy && pop));

  // reachability
  c_alloc_paused :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_busy && free_busy && alloc_entry != '0);

  c_all_held :
  cover property (@(posedge clk) disable iff (!rst_n) init_done && list_count == '0);

  c_reuse :
  cover property (@(posedge clk) disable iff (!rst_n) pop && freed_once_q && list_count == COUNT_W'(1));

endmodule
