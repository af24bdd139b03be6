// Binds the hold queue assertions
bind erm_dma_hold_queue erm_dma_hold_queue_chk #(
    .tag_t (tag_t),
    .data_t(data_t),
    .DEPTH (DEPTH)
) u_hold_queue_chk (.*);
