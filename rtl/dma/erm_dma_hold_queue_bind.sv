// Binds the hold queue assertions
bind erm_dma_hold_queue erm_dma_hold_queue_chk #(
    .TAG_W (TAG_W),
    .DATA_W(DATA_W),
    .DEPTH (DEPTH)
) u_hold_queue_chk (.*);
