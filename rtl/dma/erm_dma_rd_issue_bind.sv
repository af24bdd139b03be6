// Binds the AR issuer assertions
bind erm_dma_rd_issue erm_dma_rd_issue_chk u_issue_chk (.*);
