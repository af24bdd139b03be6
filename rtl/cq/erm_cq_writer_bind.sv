// Checker binding of the completion writer
bind erm_cq_writer erm_cq_writer_chk u_cq_writer_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_cq_cfg    (regs_cq_cfg),
    .seq_cq_cpl_cq  (seq_cq_cpl.cq),
    .cq_seq_ready   (cq_seq_ready),
    .cq_dma_wr_valid(cq_dma_wr_valid),
    .dma_cq_wr_ready(dma_cq_wr_ready),
    .cq_dma_wr      (cq_dma_wr),
    .dma_cq_wr_done (dma_cq_wr_done),
    .irq            (irq),
    .accept         (accept_write),
    .q1_valid_q     (q1_valid_q),
    .q1_push        (q1_push),
    .out_fire       (out_fire),
    .done_push_ready(done_push_ready),
    .done_valid     (done_valid),
    .error_q        (error_q),
    .cq_regs_tail   (cq_regs_tail)
);
