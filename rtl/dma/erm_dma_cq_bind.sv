// Binds the completion hand-off checker
bind erm_dma erm_dma_cq_chk u_cq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cq_dma_wr_valid(cq_dma_wr_valid),
    .dma_cq_wr_ready(dma_cq_wr_ready),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wlast(m_axi_wlast),
    .cap_wait(u_wr.aw_valid[erm_dma_pkg::WRC_CQ] && !u_wr.cq_ready),
    .w_reg_take(u_wr.w_sel_valid && u_wr.w_reg_ready),
    .cq_beat_take(u_wr.w_sel_valid && u_wr.w_reg_ready && (u_wr.order_head == erm_dma_pkg::WRC_CQ))
);
