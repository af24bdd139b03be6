// Checker binding of the watchdog
bind erm_watchdog erm_watchdog_chk u_watchdog_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .wd_seq_expire_valid(wd_seq_expire_valid),
    .wd_seq_expire_ctx  (wd_seq_expire_ctx),
    .seq_wd_expire_ready(seq_wd_expire_ready),
    .visit_expire       (visit_expire),
    .visit_ctx_q1       (visit_ctx_q1),
    .active_q           (active_q)
);
