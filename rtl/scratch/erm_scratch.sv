// Scratch manager: 256 KiB of context-addressed line storage with two reads and one write a cycle.
// Clients address lines as (context, virtual line), and the page map turns the virtual page into
// one of 256 physical pages. Translation, bank arbitration and the free-page list each sit in a
// submodule, and this level selects the write source and fans the reads out.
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

    // write port: combine results ahead of loads
    input  logic        cmb_scr_wr_valid,
    input  erm_scr_wr_t cmb_scr_wr,
    input  logic        dma_scr_wr_valid,
    output logic        scr_dma_wr_ready,
    input  erm_scr_wr_t dma_scr_wr,
    output logic        scr_dma_wr_done,

    // page reservation
    input  logic          seq_scr_alloc_valid,
    output logic          scr_seq_alloc_ready,
    input  erm_page_req_t seq_scr_alloc,
    output logic          scr_seq_alloc_done,
    input  logic          seq_scr_free_valid,
    output logic          scr_seq_free_ready,
    input  erm_page_req_t seq_scr_free,
    output logic          scr_seq_free_done,
    output npages_t       scr_seq_free_pages,

    output logic scr_all_init_done
);

  localparam int unsigned MAP_INDEX_W = CTX_W + LINE_W - PAGE_OFF_W;

  logic        init_done;

  // write source: combine results always, loads when no combine writes
  logic        wr_valid;
  logic        wr_source;
  erm_scr_wr_t wr;

  assign scr_dma_wr_ready = init_done && !cmb_scr_wr_valid;
  assign wr_valid = cmb_scr_wr_valid || (dma_scr_wr_valid && scr_dma_wr_ready);

  // a load line is in its bank in the cycle it is taken
  assign scr_dma_wr_done = dma_scr_wr_valid && scr_dma_wr_ready;
  assign wr_source = !cmb_scr_wr_valid;
  assign wr = cmb_scr_wr_valid ? cmb_scr_wr : dma_scr_wr;

  // read clients
  logic          [2:0] rd_valid;
  erm_scr_addr_t [2:0] rd_addr;
  logic          [2:0] rd_fire;
  logic          [2:0] rd_hit;
  page_t         [2:0] rd_ppage;
  logic          [2:0] rd_data_valid;
  line_t               port_a_data;
  line_t               port_b_data;
  page_t               wr_ppage_s1;

  assign rd_valid              = {tx_scr_rd_valid, dma_scr_rd_valid, cmb_scr_rd_valid};
  assign rd_addr               = {tx_scr_rd_addr, dma_scr_rd_addr, cmb_scr_rd_addr};

  assign scr_cmb_rd_ready      = rd_fire[0];
  assign scr_dma_rd_ready      = rd_fire[1];
  assign scr_tx_rd_ready       = rd_fire[2];
  assign scr_cmb_rd_data_valid = rd_data_valid[0];
  assign scr_dma_rd_data_valid = rd_data_valid[1];
  assign scr_tx_rd_data_valid  = rd_data_valid[2];
  assign scr_cmb_rd_data       = port_a_data;
  assign scr_dma_rd_data       = port_a_data;
  assign scr_tx_rd_data        = port_b_data;

  // allocation jobs on the page map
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
      .READERS(3)
  ) u_xlate (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (rd_valid),
      .rd_addr      (rd_addr),
      .rd_fire      (rd_fire),
      .rd_hit       (rd_hit),
      .rd_ppage     (rd_ppage),
      .wr_valid     (wr_valid),
      .wr_source    (wr_source),
      .wr_addr      (wr.addr),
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
      .wr_valid     (wr_valid),
      .wr_addr      (wr.addr),
      .wr_data      (wr.data),
      .wr_ppage_s1  (wr_ppage_s1),
      .rd_valid     (rd_valid),
      .rd_addr      (rd_addr),
      .rd_hit       (rd_hit),
      .rd_ppage     (rd_ppage),
      .rd_fire      (rd_fire),
      .rd_data_valid(rd_data_valid),
      .port_a_data  (port_a_data),
      .port_b_data  (port_b_data)
  );

  erm_scratch_freelist u_freelist (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (seq_scr_alloc_valid),
      .alloc_ready  (scr_seq_alloc_ready),
      .alloc        (seq_scr_alloc),
      .alloc_done   (scr_seq_alloc_done),
      .free_valid   (seq_scr_free_valid),
      .free_ready   (scr_seq_free_ready),
      .free         (seq_scr_free),
      .free_done    (scr_seq_free_done),
      .free_pages   (scr_seq_free_pages),
      .init_done    (init_done),
      .map_valid    (freelist_map_valid),
      .map_write    (freelist_map_write),
      .map_index    (freelist_map_index),
      .map_wdata    (freelist_map_wdata),
      .map_grant    (map_freelist_grant),
      .map_rsp_valid(map_freelist_rsp_valid),
      .map_rsp_page (map_freelist_rsp_page),
      .inv_valid    (freelist_map_inv_valid),
      .inv_ctx      (freelist_map_inv_ctx)
  );

  assign scr_all_init_done = init_done;

endmodule
