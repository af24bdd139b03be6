// Binds the unexpected pool assertions
bind erm_uxp_pool erm_uxp_pool_chk u_pool_chk (.*);
