// Binds the DMA engine assertions
bind erm_dma erm_dma_chk u_chk (.*);
bind erm_dma_rd_req erm_dma_rd_req_chk u_chk (.*);
bind erm_dma_rd_req erm_dma_dead_chk u_load_dead_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctx_keys  (ctx_keys),
    .wait_valid(load_valid),
    .wait_ctx  (load_head.load.ctx),
    .wait_pop  (load_pop),
    .act       (grant[RDC_LOAD]),
    .act_dead  (load_head_dead)
);
bind erm_dma_rd_req erm_dma_dead_chk u_tx_dead_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctx_keys  (ctx_keys),
    .wait_valid(tx_valid),
    .wait_ctx  (tx_head.ctx),
    .wait_pop  (tx_pop),
    .act       (grant[RDC_TX]),
    .act_dead  (tx_head_dead)
);
bind erm_dma_load_path erm_dma_dead_chk u_dead_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctx_keys  (ctx_keys),
    .wait_valid(track_valid),
    .wait_ctx  (track_head.done.ctx),
    .wait_pop  (track_pop),
    .act       (line_valid && line_ready && !line_discard),
    .act_dead  (line_dead)
);
bind erm_dma_wb erm_dma_dead_chk u_aw_dead_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctx_keys  (ctx_keys),
    .wait_valid(burst_valid_q),
    .wait_ctx  (burst_q.done.ctx),
    .wait_pop  (aw_step),
    .act       (aw_fire),
    .act_dead  (aw_abort)
);
bind erm_dma_wb erm_dma_dead_chk u_rd_dead_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctx_keys  (ctx_keys),
    .wait_valid(rd_plan_valid),
    .wait_ctx  (rd_plan.ctx),
    .wait_pop  (rd_step && (rd_index_q == rd_plan.lines - 1'b1)),
    .act       (dma_scr_rd_valid && !rd_offered_q),
    .act_dead  (ctx_work_dead(ctx_keys[rd_plan.ctx], rd_plan.inc))
);
bind erm_dma_hostwr erm_dma_dead_chk u_dead_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctx_keys  (ctx_keys),
    .wait_valid(burst_valid),
    .wait_ctx  (burst.done.ctx),
    .wait_pop  (aw_fire || burst_drop),
    .act       (aw_fire),
    .act_dead  (burst_dead)
);
bind erm_dma_busy erm_dma_busy_chk u_chk (.*);
bind erm_dma erm_dma_stage_chk u_stage_chk (.*);
