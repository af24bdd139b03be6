// Scratch page translation: the page map RAM, its single port and a small translation cache.
// Each read client keeps its current page and a prefetched next page, the write port its last
// page, and any client may hit any entry. A read waits for its miss to be filled, while a write
// looks its page up in its first stage and uses the answer in its second. A free takes the
// page map port ahead of the readers, and an allocation only in cycles that no translation
// needs. One more entry holds the operand page of the next pool replay, looked up early.
module erm_scratch_xlate
  import erm_pkg::*;
#(
    parameter  int unsigned READERS     = 3,
    localparam int unsigned MAP_INDEX_W = CTX_W + LINE_W - PAGE_OFF_W
) (
    input logic clk,
    input logic rst_n,

    // read clients
    input  logic          [READERS-1:0] rd_valid,
    input  erm_scr_addr_t [READERS-1:0] rd_addr,
    output logic          [READERS-1:0] rd_hit,
    output page_t         [READERS-1:0] rd_ppage,

    // operand line of the next pool replay, translated ahead of its read
    input logic          hint_valid,
    input erm_scr_addr_t hint_addr,

    // combine write
    input  logic          wr_valid,
    input  erm_scr_addr_t wr_addr,
    output page_t         wr_ppage_s1,

    // allocation and free
    input  logic                    job_valid,
    input  logic                    job_write,
    input  logic  [MAP_INDEX_W-1:0] job_index,
    input  page_t                   job_wdata,
    output logic                    job_grant,
    output logic                    job_rsp_valid,
    output page_t                   job_rsp_page,

    // every translation of this context is dropped while it is set
    input logic    inv_valid,
    input ctx_id_t inv_ctx
);

  localparam int unsigned VPAGE_W = LINE_W - PAGE_OFF_W;
  localparam int unsigned ENTRIES = 2 * READERS + 2;
  localparam int unsigned WRITE_ENTRY = 2 * READERS;
  localparam int unsigned HINT_ENTRY = 2 * READERS + 1;
  localparam int unsigned READER_W = (READERS > 1) ? $clog2(READERS) : 1;

  typedef logic [VPAGE_W-1:0] vpage_t;

  // cache entries: reader r owns 2r (current) and 2r+1 (next), then the write port and the hint
  logic    [ENTRIES-1:0] entry_valid_q;
  ctx_id_t               entry_ctx_q     [ENTRIES];
  vpage_t                entry_vpage_q   [ENTRIES];
  page_t                 entry_ppage_q   [ENTRIES];
  logic    [ENTRIES-1:0] entry_valid_d;
  ctx_id_t               entry_ctx_d     [ENTRIES];
  vpage_t                entry_vpage_d   [ENTRIES];
  page_t                 entry_ppage_d   [ENTRIES];

  // page map port, stage 1
  logic                  map_valid_q1;
  logic    [READERS-1:0] map_reader_q1;
  logic                  map_prefetch_q1;
  logic                  map_hint_q1;
  logic                  map_job_q1;
  ctx_id_t               map_ctx_q1;
  vpage_t                map_vpage_q1;
  page_t                 map_rdata;

  // write channel, stage 1
  logic                  wr_valid_q1;
  ctx_id_t               wr_ctx_q1;
  vpage_t                wr_vpage_q1;
  logic                  wr_hit_q1;
  page_t                 wr_ppage_q1;

  // reader lookup
  vpage_t                rd_vpage        [READERS];
  logic    [READERS-1:0] rd_own_cur;
  logic    [READERS-1:0] rd_pending;
  logic    [READERS-1:0] demand;
  logic    [READERS-1:0] prefetch;

  always_comb begin
    for (int unsigned r = 0; r < READERS; r++) begin
      rd_vpage[r] = rd_addr[r].vline[LINE_W-1:PAGE_OFF_W];
      rd_hit[r]   = 1'b0;
      rd_ppage[r] = '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (entry_valid_q[e] && (entry_ctx_q[e] == rd_addr[r].ctx) &&
            (entry_vpage_q[e] == rd_vpage[r])) begin
          rd_hit[r] = 1'b1;
          rd_ppage[r] |= entry_ppage_q[e];
        end
      end
      rd_own_cur[r] = entry_valid_q[2*r] && (entry_ctx_q[2*r] == rd_addr[r].ctx) &&
          (entry_vpage_q[2*r] == rd_vpage[r]);
      rd_pending[r] = map_valid_q1 && map_reader_q1[r];
      demand[r] = rd_valid[r] && !rd_hit[r] && !rd_pending[r];
      prefetch[r] = entry_valid_q[2*r] && !entry_valid_q[2*r+1] && !rd_pending[r] &&
          !(rd_valid[r] && !rd_hit[r]) && (entry_vpage_q[2*r] != '1);
    end
  end

  // hint lookup
  vpage_t hint_vpage;
  logic   hint_hit;
  logic   hint_lookup;

  assign hint_vpage = hint_addr.vline[LINE_W-1:PAGE_OFF_W];

  always_comb begin
    hint_hit = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (entry_valid_q[e] && (entry_ctx_q[e] == hint_addr.ctx) && (entry_vpage_q[e] == hint_vpage))
      begin
        hint_hit = 1'b1;
      end
    end
  end

  // A hint for the context being allocated would be dropped again at once, so it waits.
  assign hint_lookup = hint_valid && !hint_hit && !(map_valid_q1 && map_hint_q1) &&
      !(inv_valid && (inv_ctx == hint_addr.ctx));

  // write lookup
  vpage_t wr_vpage;
  logic   wr_install_s1;
  logic   wr_follow;
  page_t  wr_entry_ppage;
  logic   wr_hit;
  page_t  wr_ppage;
  logic   wr_lookup;

  assign wr_vpage = wr_addr.vline[LINE_W-1:PAGE_OFF_W];
  assign wr_install_s1 = wr_valid_q1 && !wr_hit_q1 && !(inv_valid && (inv_ctx == wr_ctx_q1));

  // a write to the page that stage 1 is filling takes the RAM answer directly
  assign wr_follow = wr_install_s1 && (wr_ctx_q1 == wr_addr.ctx) && (wr_vpage_q1 == wr_vpage);

  always_comb begin
    wr_hit = wr_follow;
    wr_entry_ppage = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (entry_valid_q[e] && (entry_ctx_q[e] == wr_addr.ctx) && (entry_vpage_q[e] == wr_vpage))
      begin
        wr_hit = 1'b1;
        wr_entry_ppage |= entry_ppage_q[e];
      end
    end
  end

  assign wr_ppage = wr_follow ? map_rdata : wr_entry_ppage;

  assign wr_lookup = wr_valid && !wr_hit;
  assign wr_ppage_s1 = wr_hit_q1 ? wr_ppage_q1 : map_rdata;

  // page map arbitration
  logic [    READERS-1:0] demand_grant;

  // the one-hot grant selects the reader, so the index goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   READER_W-1:0] demand_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   demand_any;
  logic [    READERS-1:0] prefetch_grant;
  logic                   prefetch_any;
  logic                   map_req;
  logic                   map_we;
  logic [MAP_INDEX_W-1:0] map_index;
  logic [    READERS-1:0] map_reader;
  logic                   map_prefetch;
  logic                   map_hint;
  logic                   job_first;

  erm_rr_arb #(
      .N(READERS)
  ) u_demand_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (demand),
      .gnt_accept(!wr_lookup && !job_first),
      .gnt       (demand_grant),
      .gnt_idx   (demand_index),
      .gnt_valid (demand_any)
  );

  // Frees go ahead of reader misses, so an aborted context's pages return one a cycle under
  // any traffic. The combine write cannot wait, so its lookup still comes first.
  assign job_first = job_valid && !job_write;
  assign prefetch_grant = prefetch & ~(prefetch - 1'b1);
  assign prefetch_any = (prefetch != '0);
  assign job_grant = job_valid && !wr_lookup && (job_first || (!demand_any && !hint_lookup));

  always_comb begin
    map_req      = 1'b1;
    map_we       = 1'b0;
    map_index    = '0;
    map_reader   = '0;
    map_prefetch = 1'b0;
    map_hint     = 1'b0;
    if (wr_lookup) begin
      map_index = {wr_addr.ctx, wr_vpage};
    end else if (job_first) begin
      map_we    = job_write;
      map_index = job_index;
    end else if (demand_any) begin
      map_reader = demand_grant;
      for (int unsigned r = 0; r < READERS; r++) begin
        if (demand_grant[r]) begin
          map_index = {rd_addr[r].ctx, rd_vpage[r]};
        end
      end
    end else if (hint_lookup) begin
      map_hint  = 1'b1;
      map_index = {hint_addr.ctx, hint_vpage};
    end else if (job_valid) begin
      map_we    = job_write;
      map_index = job_index;
    end else if (prefetch_any) begin
      map_reader   = prefetch_grant;
      map_prefetch = 1'b1;
      for (int unsigned r = 0; r < READERS; r++) begin
        if (prefetch_grant[r]) begin
          map_index = {entry_ctx_q[2*r], vpage_t'(entry_vpage_q[2*r] + 1'b1)};
        end
      end
    end else begin
      map_req = 1'b0;
    end
  end

  erm_ram_1p #(
      .WIDTH(PAGE_W),
      .DEPTH(N_CTX << VPAGE_W)
  ) u_map (
      .clk      (clk),
      .req_en   (map_req),
      .req_we   (map_we),
      .req_addr (map_index),
      .req_wdata(job_wdata),
      .rsp_rdata(map_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q1  <= 1'b0;
      map_reader_q1 <= '0;
      map_job_q1    <= 1'b0;
      map_hint_q1   <= 1'b0;
    end else begin
      map_valid_q1  <= map_req;
      map_reader_q1 <= map_reader;
      map_job_q1    <= job_grant && !job_write;
      map_hint_q1   <= map_hint;
    end
  end

  always_ff @(posedge clk) begin
    if (map_req) begin
      map_prefetch_q1 <= map_prefetch;
      map_ctx_q1      <= map_index[MAP_INDEX_W-1:VPAGE_W];
      map_vpage_q1    <= map_index[VPAGE_W-1:0];
    end
  end

  assign job_rsp_valid = map_job_q1;
  assign job_rsp_page  = map_rdata;

  // write channel stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q1 <= 1'b0;
    end else begin
      wr_valid_q1 <= wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      wr_ctx_q1   <= wr_addr.ctx;
      wr_vpage_q1 <= wr_vpage;
      wr_hit_q1   <= wr_hit;
      wr_ppage_q1 <= wr_ppage;
    end
  end

  // entry updates
  always_comb begin
    entry_valid_d = entry_valid_q;
    entry_ctx_d   = entry_ctx_q;
    entry_vpage_d = entry_vpage_q;
    entry_ppage_d = entry_ppage_q;

    for (int unsigned r = 0; r < READERS; r++) begin
      if (map_valid_q1 && map_reader_q1[r]) begin
        if (map_prefetch_q1) begin
          entry_valid_d[2*r+1] = 1'b1;
          entry_ctx_d[2*r+1]   = map_ctx_q1;
          entry_vpage_d[2*r+1] = map_vpage_q1;
          entry_ppage_d[2*r+1] = map_rdata;
        end else begin
          entry_valid_d[2*r]   = 1'b1;
          entry_ctx_d[2*r]     = map_ctx_q1;
          entry_vpage_d[2*r]   = map_vpage_q1;
          entry_ppage_d[2*r]   = map_rdata;
          entry_valid_d[2*r+1] = 1'b0;
        end
      end else if (rd_valid[r] && rd_hit[r] && !rd_own_cur[r]) begin
        // A read that hits another entry takes it over at once, not when it fires. It may wait
        // for its bank while that entry's owner refills it, and would then miss behind a free.
        entry_valid_d[2*r]   = 1'b1;
        entry_ctx_d[2*r]     = rd_addr[r].ctx;
        entry_vpage_d[2*r]   = rd_vpage[r];
        entry_ppage_d[2*r]   = rd_ppage[r];
        entry_valid_d[2*r+1] = 1'b0;
      end
    end

    if (map_valid_q1 && map_hint_q1) begin
      entry_valid_d[HINT_ENTRY] = 1'b1;
      entry_ctx_d[HINT_ENTRY]   = map_ctx_q1;
      entry_vpage_d[HINT_ENTRY] = map_vpage_q1;
      entry_ppage_d[HINT_ENTRY] = map_rdata;
    end

    if (wr_valid_q1 && !wr_hit_q1) begin
      entry_valid_d[WRITE_ENTRY] = 1'b1;
      entry_ctx_d[WRITE_ENTRY]   = wr_ctx_q1;
      entry_vpage_d[WRITE_ENTRY] = wr_vpage_q1;
      entry_ppage_d[WRITE_ENTRY] = map_rdata;
    end

    // allocation rewrites the map, so nothing of that context may stay cached
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (inv_valid && (entry_ctx_d[e] == inv_ctx)) begin
        entry_valid_d[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      entry_valid_q <= entry_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (entry_valid_d[e]) begin
        entry_ctx_q[e]   <= entry_ctx_d[e];
        entry_vpage_q[e] <= entry_vpage_d[e];
        entry_ppage_q[e] <= entry_ppage_d[e];
      end
    end
  end

endmodule
