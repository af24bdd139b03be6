// Checker binding of the counter unit
bind erm_counters erm_counters_chk u_counters_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rx_cnt_valid         (rx_cnt_evt.valid),
    .rx_cnt_idx           (rx_cnt_evt.idx),
    .uxp_cnt_valid        (uxp_cnt_evt.valid),
    .uxp_cnt_idx          (uxp_cnt_evt.idx),
    .seq_cnt_valid        (seq_cnt_evt.valid),
    .seq_cnt_idx          (seq_cnt_evt.idx),
    .regs_cnt_rd_valid    (regs_cnt_rd_valid),
    .cnt_regs_rd_ready    (cnt_regs_rd_ready),
    .regs_cnt_rd_comm     (regs_cnt_rd_comm),
    .regs_cnt_rd_idx      (regs_cnt_rd_idx),
    .cnt_regs_rd_rsp_valid(cnt_regs_rd_rsp_valid),
    .alloc_fail           (alloc_fail),
    .clear_valid_q1       (clear_valid_q1),
    .clear_push_ready     (clear_push_ready),
    .rmw_write_q          (rmw_write_q),
    .ram_en               (ram_en)
);
