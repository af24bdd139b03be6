// Matcher checker binding
bind erm_uxp erm_uxp_chk u_chk (.*);
