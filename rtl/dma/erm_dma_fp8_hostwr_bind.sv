// Binds the host-write narrowing assertions
bind erm_dma_fp8_hostwr erm_dma_fp8_hostwr_chk u_chk (.*);
