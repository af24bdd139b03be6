// Combine path checker
bind erm_combine erm_combine_chk u_combine_chk (.*);
