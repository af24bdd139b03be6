// Port protocol assertions of the scratch manager
module erm_scratch_chk
  import erm_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          cmb_scr_rd_valid,
    input logic          scr_cmb_rd_ready,
    input erm_scr_addr_t cmb_scr_rd_addr,
    input logic          scr_cmb_rd_data_valid,
    input logic          dma_scr_rd_valid,
    input logic          scr_dma_rd_ready,
    input erm_scr_addr_t dma_scr_rd_addr,
    input logic          scr_dma_rd_data_valid,
    input logic          tx_scr_rd_valid,
    input logic          scr_tx_rd_ready,
    input erm_scr_addr_t tx_scr_rd_addr,
    input logic          scr_tx_rd_data_valid,
    input logic          cmb_scr_wr_valid,
    input logic          dma_scr_wr_valid,
    input logic          scr_dma_wr_ready,
    input erm_scr_wr_t   dma_scr_wr,
    input logic          scr_dma_wr_done,
    input logic          seq_scr_alloc_valid,
    input logic          scr_seq_alloc_ready,
    input erm_page_req_t seq_scr_alloc,
    input logic          seq_scr_free_valid,
    input logic          scr_seq_free_ready,
    input erm_page_req_t seq_scr_free,
    input npages_t       scr_seq_free_pages,
    input logic          scr_all_init_done,

    // load queue head, and the keys it is judged by
    // only the abort flags and tags of the keys are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_ctx_key_t [N_CTX-1:0] seq_scr_ctx_keys,
    input erm_scr_wr_t              load_head_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input inc_t                     load_head_inc_q,
    input logic                     load_head_valid_q,
    input logic                     load_pop,
    input logic                     load_drop,

    // internal, of which only addresses and the context of a map index are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_scr_wr_t                                 cmb_scr_wr,
    input page_t                                       wr_ppage_s1,
    input logic          [                        3:0] rd_fire,
    input logic          [                        3:0] rd_hit,
    input erm_scr_addr_t [                        3:0] rd_addr,
    input page_t         [                        3:0] rd_ppage,
    input logic                                        freelist_map_write,
    input logic          [CTX_W+LINE_W-PAGE_OFF_W-1:0] freelist_map_index,
    input page_t                                       freelist_map_wdata,
    input logic                                        map_freelist_grant,
    input logic                                        map_freelist_rsp_valid,
    input page_t                                       map_freelist_rsp_page
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // A head of a dead load leaves in the cycle after scratch sees it dead, without its bank.
  logic head_dead;
  logic head_dead_q;

  assign head_dead = load_head_valid_q && ctx_work_dead(
      seq_scr_ctx_keys[load_head_q.addr.ctx], load_head_inc_q
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_dead_q <= 1'b0;
    end else begin
      head_dead_q <= head_dead && !load_pop;
    end
  end

  scratch_load_stage :
  assert property (head_dead && head_dead_q |-> load_drop)
  else
    $error(
        "scratch load stage: context %0d line of a dead load still waits at the load queue head",
        load_head_q.addr.ctx
    );

  // valid held with stable data until ready
  cmb_rd_stable :
  assert property (cmb_scr_rd_valid && !scr_cmb_rd_ready |=> cmb_scr_rd_valid && $stable(
      cmb_scr_rd_addr
  ));
  dma_rd_stable :
  assert property (dma_scr_rd_valid && !scr_dma_rd_ready |=> dma_scr_rd_valid && $stable(
      dma_scr_rd_addr
  ));
  tx_rd_stable :
  assert property (tx_scr_rd_valid && !scr_tx_rd_ready |=> tx_scr_rd_valid && $stable(
      tx_scr_rd_addr
  ));
  dma_wr_stable :
  assert property (dma_scr_wr_valid && !scr_dma_wr_ready |=> dma_scr_wr_valid && $stable(
      dma_scr_wr
  ));
  // a waiting allocation is withdrawn when its context aborts
  alloc_stable :
  assert property (seq_scr_alloc_valid && !scr_seq_alloc_ready |=> (seq_scr_alloc_valid && $stable(
      seq_scr_alloc
  )) || seq_scr_ctx_keys[$past(
      seq_scr_alloc.ctx
  )].aborting);
  free_stable :
  assert property (seq_scr_free_valid && !scr_seq_free_ready |=> seq_scr_free_valid && $stable(
      seq_scr_free
  ));

  // nothing accepted before the list is filled, and readies are grants
  no_accept_before_init :
  assert property (!scr_all_init_done |-> !(scr_cmb_rd_ready || scr_dma_rd_ready ||
      scr_tx_rd_ready || scr_dma_wr_ready || scr_seq_alloc_ready || scr_seq_free_ready));
  no_combine_write_before_init :
  assert property (cmb_scr_wr_valid |-> scr_all_init_done);
  ready_needs_valid :
  assert property (!(scr_cmb_rd_ready && !cmb_scr_rd_valid) &&
      !(scr_dma_rd_ready && !dma_scr_rd_valid) && !(scr_tx_rd_ready && !tx_scr_rd_valid));

  // fixed read latency
  cmb_rd_latency :
  assert property (cmb_scr_rd_valid && scr_cmb_rd_ready |-> ##SCRATCH_RD_LAT scr_cmb_rd_data_valid);
  dma_rd_latency :
  assert property (dma_scr_rd_valid && scr_dma_rd_ready |-> ##SCRATCH_RD_LAT scr_dma_rd_data_valid);
  tx_rd_latency :
  assert property (tx_scr_rd_valid && scr_tx_rd_ready |-> ##SCRATCH_RD_LAT scr_tx_rd_data_valid);
  cmb_rd_data_requested :
  assert property (scr_cmb_rd_data_valid |-> $past(
      cmb_scr_rd_valid && scr_cmb_rd_ready, SCRATCH_RD_LAT
  ));
  dma_rd_data_requested :
  assert property (scr_dma_rd_data_valid |-> $past(
      dma_scr_rd_valid && scr_dma_rd_ready, SCRATCH_RD_LAT
  ));
  tx_rd_data_requested :
  assert property (scr_tx_rd_data_valid |-> $past(
      tx_scr_rd_valid && scr_tx_rd_ready, SCRATCH_RD_LAT
  ));

  // One acknowledgement for each load line taken. The count includes the line whose
  // acknowledgement is on the port, so it can reach three.
  logic [1:0] loads_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loads_waiting_q <= '0;
    end else begin
      loads_waiting_q <= loads_waiting_q + 2'(dma_scr_wr_valid && scr_dma_wr_ready) -
          2'(scr_dma_wr_done);
    end
  end

  load_done_after_take :
  assert property (scr_dma_wr_done |-> loads_waiting_q != '0);
  load_queue_two_deep :
  assert property (loads_waiting_q - 2'(scr_dma_wr_done) <= 2'd2);
  load_ready_from_room :
  assert property (scr_dma_wr_ready |-> loads_waiting_q != 2'd2 || scr_dma_wr_done);

  // the sequencer never asks for more pages than are free
  alloc_within_free :
  assert property (seq_scr_alloc_valid |-> seq_scr_alloc.pages <= scr_seq_free_pages);

  // Every bank access lands on a page that its context owns. Ownership follows the page-map
  // writes of allocations and the pages that frees push back.
  localparam int FREE = -1;

  int      owner       [N_PAGES];
  logic    wr_valid_q1;
  ctx_id_t wr_ctx_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < N_PAGES; p++) owner[p] <= FREE;
      wr_valid_q1 <= 1'b0;
    end else begin
      wr_valid_q1 <= cmb_scr_wr_valid;
      wr_ctx_q1   <= cmb_scr_wr.addr.ctx;
      if (map_freelist_grant && freelist_map_write) begin
        owner[freelist_map_wdata] <= int'(freelist_map_index[CTX_W+LINE_W-PAGE_OFF_W-1-:CTX_W]);
      end
      if (map_freelist_rsp_valid) begin
        owner[map_freelist_rsp_page] <= FREE;
      end
      if (wr_valid_q1 && owner[wr_ppage_s1] != int'(wr_ctx_q1)) begin
        $error("scratch: context %0d writes page %0d held by %0d", wr_ctx_q1, wr_ppage_s1,
               owner[wr_ppage_s1]);
      end
      for (int i = 0; i < 4; i++) begin
        if (rd_fire[i] && rd_hit[i] && owner[rd_ppage[i]] != int'(rd_addr[i].ctx)) begin
          $error("scratch: context %0d %s page %0d held by %0d", rd_addr[i].ctx,
                 (i == 3) ? "loads into" : "reads", rd_ppage[i], owner[rd_ppage[i]]);
        end
      end
    end
  end

  // Accesses stay below the pages mapped in the context's current allocation, so the entries
  // that a stopped allocation left from an earlier life are never translated for them.
  localparam int unsigned VPAGE_W = LINE_W - PAGE_OFF_W;

  int mapped[N_CTX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N_CTX; c++) mapped[c] <= 0;
    end else begin
      if (seq_scr_alloc_valid && scr_seq_alloc_ready) begin
        mapped[seq_scr_alloc.ctx] <= 0;
      end
      if (map_freelist_grant && freelist_map_write) begin
        mapped[freelist_map_index[CTX_W+VPAGE_W-1-:CTX_W]] <=
            int'(freelist_map_index[VPAGE_W-1:0]) + 1;
      end
      if (cmb_scr_wr_valid && (int'(cmb_scr_wr.addr.vline >> PAGE_OFF_W) >=
                               mapped[cmb_scr_wr.addr.ctx])) begin
        $error("scratch: context %0d writes line %0d beyond its %0d mapped pages",
               cmb_scr_wr.addr.ctx, cmb_scr_wr.addr.vline, mapped[cmb_scr_wr.addr.ctx]);
      end
      for (int i = 0; i < 4; i++) begin
        if (rd_fire[i] && (int'(rd_addr[i].vline >> PAGE_OFF_W) >= mapped[rd_addr[i].ctx])) begin
          $error("scratch: context %0d %s line %0d beyond its %0d mapped pages", rd_addr[i].ctx,
                 (i == 3) ? "loads into" : "reads", rd_addr[i].vline, mapped[rd_addr[i].ctx]);
        end
      end
    end
  end

endmodule
