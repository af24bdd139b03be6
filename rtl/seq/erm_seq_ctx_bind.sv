// Binds the context table assertions
bind erm_seq_ctx erm_seq_ctx_chk u_ctx_chk (.*);
