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

endmodule
