// Binds the load widening assertions
bind erm_dma_fp8_load erm_dma_fp8_load_chk u_chk (.*);
