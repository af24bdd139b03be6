// Free-page list checker
bind erm_scratch_freelist erm_scratch_freelist_chk u_freelist_chk (.*);
