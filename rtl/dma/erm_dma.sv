module erm_dma
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 master
    output logic  [ AXI_ID_W-1:0] m_axi_awid,
    output addr_t                 m_axi_awaddr,
    output logic  [AXI_LEN_W-1:0] m_axi_awlen,
    output logic  [          2:0] m_axi_awsize,
    output logic  [          1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output line_t                 m_axi_wdata,
    output keep_t                 m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic  [ AXI_ID_W-1:0] m_axi_bid,
    input  logic  [          1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic  [ AXI_ID_W-1:0] m_axi_arid,
    output addr_t                 m_axi_araddr,
    output logic  [AXI_LEN_W-1:0] m_axi_arlen,
    output logic  [          2:0] m_axi_arsize,
    output logic  [          1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic  [ AXI_ID_W-1:0] m_axi_rid,
    input  line_t                 m_axi_rdata,
    input  logic  [          1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // command fetch
    input  logic            sq_dma_fetch_valid,
    output logic            dma_sq_fetch_ready,
    input  erm_fetch_req_t  sq_dma_fetch,
    output logic            dma_sq_beat_valid,
    input  logic            sq_dma_beat_ready,
    output erm_fetch_beat_t dma_sq_beat,

    // loads into scratch
    input  logic          seq_dma_load_valid,
    output logic          dma_seq_load_ready,
    input  erm_load_req_t seq_dma_load,
    output logic          dma_seq_load_done_valid,
    output erm_dma_done_t dma_seq_load_done,
    output logic          dma_scr_wr_valid,
    input  logic          scr_dma_wr_ready,
    output erm_scr_wr_t   dma_scr_wr,

    // write-back from scratch
    input  logic          seq_dma_wb_valid,
    output logic          dma_seq_wb_ready,
    input  erm_wb_req_t   seq_dma_wb,
    output logic          dma_seq_wb_done_valid,
    output erm_dma_done_t dma_seq_wb_done,
    output logic          dma_scr_rd_valid,
    input  logic          scr_dma_rd_ready,
    output erm_scr_addr_t dma_scr_rd_addr,
    input  logic          scr_dma_rd_data_valid,
    input  line_t         scr_dma_rd_data,

    // host-sourced packet payload
    input  logic           tx_dma_rd_valid,
    output logic           dma_tx_rd_ready,
    input  erm_txrd_req_t  tx_dma_rd,
    output logic           dma_tx_beat_valid,
    input  logic           tx_dma_beat_ready,
    output erm_txrd_beat_t dma_tx_beat,

    // received payload to host
    input  logic             cmb_dma_hostwr_valid,
    output logic             dma_cmb_hostwr_ready,
    input  erm_hostwr_beat_t cmb_dma_hostwr,
    output logic             dma_uxp_hostwr_done_valid,
    output erm_dma_done_t    dma_uxp_hostwr_done,

    // completion entries
    input  logic           cq_dma_wr_valid,
    output logic           dma_cq_wr_ready,
    input  erm_cplwr_req_t cq_dma_wr,
    output logic           dma_cq_wr_done
);

endmodule
