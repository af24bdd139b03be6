// The packet builder's send-done payload as the matcher sees it, only while its valid is high.
// Every other output is left open, so only the logic behind the payload is compared.
module erm_pkt_tx_done_read
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic uxp_tx_send_valid,
    input erm_send_t uxp_tx_send,
    input logic uxp_tx_ctl_valid,
    input erm_ctl_pkt_t uxp_tx_ctl,
    input logic rx_tx_ctl_valid,
    input erm_ctl_pkt_t rx_tx_ctl,
    input logic seq_tx_ctl_valid,
    input erm_ctl_pkt_t seq_tx_ctl,
    input logic scr_tx_rd_ready,
    input logic scr_tx_rd_data_valid,
    input line_t scr_tx_rd_data,
    input logic dma_tx_rd_ready,
    input logic dma_tx_beat_valid,
    input erm_txrd_beat_t dma_tx_beat,
    input logic m_axis_tx_tready,
    output erm_dma_done_t send_done_read
);

  logic send_done_valid;
  erm_dma_done_t send_done;

  /* verilator lint_off PINCONNECTEMPTY */
  erm_pkt_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .uxp_tx_send_valid(uxp_tx_send_valid),
      .tx_uxp_send_ready(),
      .uxp_tx_send(uxp_tx_send),
      .tx_uxp_send_done_valid(send_done_valid),
      .tx_uxp_send_done(send_done),
      .uxp_tx_ctl_valid(uxp_tx_ctl_valid),
      .tx_uxp_ctl_ready(),
      .uxp_tx_ctl(uxp_tx_ctl),
      .rx_tx_ctl_valid(rx_tx_ctl_valid),
      .tx_rx_ctl_ready(),
      .rx_tx_ctl(rx_tx_ctl),
      .seq_tx_ctl_valid(seq_tx_ctl_valid),
      .tx_seq_ctl_ready(),
      .seq_tx_ctl(seq_tx_ctl),
      .tx_scr_rd_valid(),
      .scr_tx_rd_ready(scr_tx_rd_ready),
      .tx_scr_rd_addr(),
      .scr_tx_rd_data_valid(scr_tx_rd_data_valid),
      .scr_tx_rd_data(scr_tx_rd_data),
      .tx_dma_rd_valid(),
      .dma_tx_rd_ready(dma_tx_rd_ready),
      .tx_dma_rd(),
      .dma_tx_beat_valid(dma_tx_beat_valid),
      .tx_dma_beat_ready(),
      .dma_tx_beat(dma_tx_beat),
      .m_axis_tx_tdata(),
      .m_axis_tx_tkeep(),
      .m_axis_tx_tlast(),
      .m_axis_tx_tuser(),
      .m_axis_tx_tvalid(),
      .m_axis_tx_tready(m_axis_tx_tready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign send_done_read = send_done_valid ? send_done : '0;

endmodule
