// Binds the DMA engine assertions
bind erm_dma erm_dma_chk u_chk (.*);
bind erm_dma_rd_req erm_dma_rd_req_chk u_chk (.*);
