// Binds the payload widening assertions
bind erm_dma_fp8_tx erm_dma_fp8_tx_chk u_chk (.*);
