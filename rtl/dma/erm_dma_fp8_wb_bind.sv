// Binds the write-back narrowing assertions
bind erm_dma_fp8_wb erm_dma_fp8_wb_chk u_chk (.*);
