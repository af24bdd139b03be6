// Binds the pair state assertions
bind erm_uxp_pairs erm_uxp_pairs_chk u_pairs_chk (.*);
