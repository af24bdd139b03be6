module erm_pkt_tx
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // data packets released by the match pipeline
    input  logic          uxp_tx_send_valid,
    output logic          tx_uxp_send_ready,
    input  erm_send_t     uxp_tx_send,
    output logic          tx_uxp_send_done_valid,
    output erm_dma_done_t tx_uxp_send_done,

    // control packets: retries, abort answers, aborts to partners
    input  logic         uxp_tx_ctl_valid,
    output logic         tx_uxp_ctl_ready,
    input  erm_ctl_pkt_t uxp_tx_ctl,
    input  logic         rx_tx_ctl_valid,
    output logic         tx_rx_ctl_ready,
    input  erm_ctl_pkt_t rx_tx_ctl,
    input  logic         seq_tx_ctl_valid,
    output logic         tx_seq_ctl_ready,
    input  erm_ctl_pkt_t seq_tx_ctl,

    // payload from scratch read port B
    output logic          tx_scr_rd_valid,
    input  logic          scr_tx_rd_ready,
    output erm_scr_addr_t tx_scr_rd_addr,
    input  logic          scr_tx_rd_data_valid,
    input  line_t         scr_tx_rd_data,

    // payload from host
    output logic           tx_dma_rd_valid,
    input  logic           dma_tx_rd_ready,
    output erm_txrd_req_t  tx_dma_rd,
    input  logic           dma_tx_beat_valid,
    output logic           tx_dma_beat_ready,
    input  erm_txrd_beat_t dma_tx_beat,

    // transmit stream
    output line_t   m_axis_tx_tdata,
    output keep_t   m_axis_tx_tkeep,
    output logic    m_axis_tx_tlast,
    output handle_t m_axis_tx_tuser,
    output logic    m_axis_tx_tvalid,
    input  logic    m_axis_tx_tready
);

endmodule
