// Scratch manager: 256 KiB of context-addressed line storage with two reads and two writes a
// cycle. Clients address lines as (context, virtual line), and the page map turns the virtual page
// into one of 256 physical pages. Translation, bank arbitration and the free-page list each sit
// in a submodule. This level fans the reads out and keeps the two-entry load queue, whose head is
// translated like a fourth reader and written to its bank in a cycle that the other ports leave
// it free.
module erm_scratch
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // read port A: combine operands ahead of write-back reads
    input  logic          cmb_scr_rd_valid,
    output logic          scr_cmb_rd_ready,
    input  erm_scr_addr_t cmb_scr_rd_addr,
    output logic          scr_cmb_rd_data_valid,
    output line_t         scr_cmb_rd_data,
    input  logic          uxp_scr_hint_valid,
    input  erm_scr_addr_t uxp_scr_hint_addr,
    input  logic          dma_scr_rd_valid,
    output logic          scr_dma_rd_ready,
    input  erm_scr_addr_t dma_scr_rd_addr,
    output logic          scr_dma_rd_data_valid,
    output line_t         scr_dma_rd_data,

    // read port B: packet payload
    input  logic          tx_scr_rd_valid,
    output logic          scr_tx_rd_ready,
    input  erm_scr_addr_t tx_scr_rd_addr,
    output logic          scr_tx_rd_data_valid,
    output line_t         scr_tx_rd_data,

    // combine write port
    input logic        cmb_scr_wr_valid,
    input erm_scr_wr_t cmb_scr_wr,

    // load write port
    input  logic        dma_scr_wr_valid,
    output logic        scr_dma_wr_ready,
    input  erm_scr_wr_t dma_scr_wr,
    input  inc_t        dma_scr_wr_inc,
    output logic        scr_dma_wr_done,

    // keys for dead load lines, of which only the abort flags and tags are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_ctx_key_t [N_CTX-1:0] seq_scr_ctx_keys,
    /* verilator lint_on UNUSEDSIGNAL */

    // page reservation
    input  logic          seq_scr_alloc_valid,
    output logic          scr_seq_alloc_ready,
    input  erm_page_req_t seq_scr_alloc,
    output logic          scr_seq_alloc_done,
    output npages_t       scr_seq_alloc_pages,
    input  logic          seq_scr_free_valid,
    output logic          scr_seq_free_ready,
    input  erm_page_req_t seq_scr_free,
    output logic          scr_seq_free_done,
    output npages_t       scr_seq_free_pages,

    output logic scr_all_init_done
);

  localparam int unsigned MAP_INDEX_W = CTX_W + LINE_W - PAGE_OFF_W;

  localparam int unsigned READERS = 3;
  localparam int unsigned LOOKUPS = READERS + 1;
  localparam int unsigned LOAD = READERS;

  logic              init_done;

  // load queue, two entries
  logic              load_push;
  logic              load_pop;
  logic              load_head_valid_q;
  logic              load_tail_valid_q;
  erm_scr_wr_t       load_head_q;
  erm_scr_wr_t       load_tail_q;
  logic              load_room_q;
  logic              load_done_q;
  inc_t              load_head_inc_q;
  inc_t              load_tail_inc_q;
  logic              load_dead_q;
  logic              load_drop;
  erm_scr_wr_t       load_next;
  inc_t              load_next_inc;
  logic              load_head_dead;
  logic              load_next_dead;
  logic        [1:0] load_count;
  logic        [1:0] load_count_next;

  assign load_push = dma_scr_wr_valid && load_room_q;
  assign load_count = 2'(load_head_valid_q) + 2'(load_tail_valid_q);
  assign load_count_next = load_count + 2'(load_push) - 2'(load_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_head_valid_q <= 1'b0;
      load_tail_valid_q <= 1'b0;
      load_room_q       <= 1'b0;
      load_done_q       <= 1'b0;
      load_dead_q       <= 1'b0;
    end else begin
      load_head_valid_q <= (load_count_next != '0);
      load_tail_valid_q <= (load_count_next == 2'd2);
      load_room_q       <= init_done && (load_count_next != 2'd2);
      load_done_q       <= load_pop;
      load_dead_q       <= (load_pop || !load_head_valid_q) ? load_next_dead : load_head_dead;
    end
  end

  // A dead head leaves without its bank or page and is acknowledged like a written line. Its
  // flag is judged a cycle ahead for both candidates of the next head, so only a two-way pick
  // follows the bank decision. The slot is not admitted again before the acknowledgement, so
  // the tag cannot come round meanwhile.
  assign load_drop = load_head_valid_q && load_dead_q;
  assign load_next = load_tail_valid_q ? load_tail_q : dma_scr_wr;
  assign load_next_inc = load_tail_valid_q ? load_tail_inc_q : dma_scr_wr_inc;
  assign load_head_dead = ctx_work_dead(seq_scr_ctx_keys[load_head_q.addr.ctx], load_head_inc_q);
  assign load_next_dead = ctx_work_dead(seq_scr_ctx_keys[load_next.addr.ctx], load_next_inc);

  // An empty or leaving head always loads, and the tail loads behind any valid head, so the
  // late bank decision reaches only the head's enable.
  always_ff @(posedge clk) begin
    if (load_pop || !load_head_valid_q) begin
      load_head_q     <= load_next;
      load_head_inc_q <= load_next_inc;
    end
    if (load_push && load_head_valid_q) begin
      load_tail_q     <= dma_scr_wr;
      load_tail_inc_q <= dma_scr_wr_inc;
    end
  end

  assign scr_dma_wr_ready = load_room_q;
  assign scr_dma_wr_done  = load_done_q;

  // read clients, with the load queue head looked up as a fourth
  logic          [LOOKUPS-1:0] rd_valid;
  erm_scr_addr_t [LOOKUPS-1:0] rd_addr;
  logic          [LOOKUPS-1:0] rd_fire;
  logic          [LOOKUPS-1:0] rd_hit;
  page_t         [LOOKUPS-1:0] rd_ppage;
  logic          [READERS-1:0] rd_data_valid;
  line_t                       port_a_data;
  line_t                       port_b_data;
  page_t                       wr_ppage_s1;

  assign rd_valid = {
    load_head_valid_q && !load_drop, tx_scr_rd_valid, dma_scr_rd_valid, cmb_scr_rd_valid
  };
  assign rd_addr = {load_head_q.addr, tx_scr_rd_addr, dma_scr_rd_addr, cmb_scr_rd_addr};
  assign load_pop = rd_fire[LOAD] || load_drop;

  assign scr_cmb_rd_ready = rd_fire[0];
  assign scr_dma_rd_ready = rd_fire[1];
  assign scr_tx_rd_ready = rd_fire[2];
  assign scr_cmb_rd_data_valid = rd_data_valid[0];
  assign scr_dma_rd_data_valid = rd_data_valid[1];
  assign scr_tx_rd_data_valid = rd_data_valid[2];
  assign scr_cmb_rd_data = port_a_data;
  assign scr_dma_rd_data = port_a_data;
  assign scr_tx_rd_data = port_b_data;

  // allocation jobs on the page map, stopped by the abort of their context
  logic    [      N_CTX-1:0] ctx_aborting;
  logic                      freelist_map_valid;
  logic                      freelist_map_write;
  logic    [MAP_INDEX_W-1:0] freelist_map_index;
  page_t                     freelist_map_wdata;
  logic                      map_freelist_grant;
  logic                      map_freelist_rsp_valid;
  page_t                     map_freelist_rsp_page;
  logic                      freelist_map_inv_valid;
  ctx_id_t                   freelist_map_inv_ctx;

  erm_scratch_xlate #(
      .READERS(LOOKUPS)
  ) u_xlate (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (rd_valid),
      .rd_addr      (rd_addr),
      .rd_hit       (rd_hit),
      .rd_ppage     (rd_ppage),
      .hint_valid   (uxp_scr_hint_valid),
      .hint_addr    (uxp_scr_hint_addr),
      .wr_valid     (cmb_scr_wr_valid),
      .wr_addr      (cmb_scr_wr.addr),
      .wr_ppage_s1  (wr_ppage_s1),
      .job_valid    (freelist_map_valid),
      .job_write    (freelist_map_write),
      .job_index    (freelist_map_index),
      .job_wdata    (freelist_map_wdata),
      .job_grant    (map_freelist_grant),
      .job_rsp_valid(map_freelist_rsp_valid),
      .job_rsp_page (map_freelist_rsp_page),
      .inv_valid    (freelist_map_inv_valid),
      .inv_ctx      (freelist_map_inv_ctx)
  );

  erm_scratch_banks u_banks (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (init_done),
      .wr_valid     (cmb_scr_wr_valid),
      .wr_addr      (cmb_scr_wr.addr),
      .wr_data      (cmb_scr_wr.data),
      .wr_ppage_s1  (wr_ppage_s1),
      .rd_valid     (rd_valid[READERS-1:0]),
      .rd_addr      (rd_addr[READERS-1:0]),
      .rd_hit       (rd_hit[READERS-1:0]),
      .rd_ppage     (rd_ppage[READERS-1:0]),
      .rd_fire      (rd_fire[READERS-1:0]),
      .ld_valid     (load_head_valid_q && !load_drop),
      .ld_offset    (load_head_q.addr.vline[PAGE_OFF_W-1:0]),
      .ld_data      (load_head_q.data),
      .ld_hit       (rd_hit[LOAD]),
      .ld_ppage     (rd_ppage[LOAD]),
      .ld_fire      (rd_fire[LOAD]),
      .rd_data_valid(rd_data_valid),
      .port_a_data  (port_a_data),
      .port_b_data  (port_b_data)
  );

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      ctx_aborting[c] = seq_scr_ctx_keys[c].aborting;
    end
  end

  erm_scratch_freelist u_freelist (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (seq_scr_alloc_valid),
      .alloc_ready     (scr_seq_alloc_ready),
      .alloc           (seq_scr_alloc),
      .alloc_done      (scr_seq_alloc_done),
      .alloc_done_pages(scr_seq_alloc_pages),
      .free_valid      (seq_scr_free_valid),
      .free_ready      (scr_seq_free_ready),
      .free            (seq_scr_free),
      .free_done       (scr_seq_free_done),
      .free_pages      (scr_seq_free_pages),
      .init_done       (init_done),
      .ctx_aborting    (ctx_aborting),
      .map_valid       (freelist_map_valid),
      .map_write       (freelist_map_write),
      .map_index       (freelist_map_index),
      .map_wdata       (freelist_map_wdata),
      .map_grant       (map_freelist_grant),
      .map_rsp_valid   (map_freelist_rsp_valid),
      .map_rsp_page    (map_freelist_rsp_page),
      .inv_valid       (freelist_map_inv_valid),
      .inv_ctx         (freelist_map_inv_ctx)
  );

  assign scr_all_init_done = init_done;

endmodule
