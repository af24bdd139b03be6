// Checker binding of the counter unit
bind erm_counters erm_counters_chk u_counters_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rx_cnt_evt           (rx_cnt_evt),
    .uxp_cnt_evt          (uxp_cnt_evt),
    .seq_cnt_evt          (seq_cnt_evt),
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
