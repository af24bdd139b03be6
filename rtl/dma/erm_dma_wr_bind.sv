// Binds the write hub assertions
bind erm_dma_wr erm_dma_wr_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .aw_valid    (aw_valid),
    .cq_issue    (cq_issue),
    .data_issue  (data_issue),
    .cq_yield    (cq_yield),
    .cq_ready    (cq_ready),
    .data_gnt_valid(data_gnt_valid),
    .data_ready  (data_ready),
    .cq_writes_q (cq_writes_q),
    .issue_id    (aw_in.id),
    .pending_q   (pending_q),
    .writes_q    (writes_q),
    .cq_streak_q (cq_streak_q),
    .order_valid (order_valid),
    .order_narrow(order_narrow),
    .w_reg_ready (w_reg_ready),
    .w_sel_valid (w_sel_valid),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready)
);
