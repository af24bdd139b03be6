// Matcher checker binding
bind erm_uxp erm_uxp_chk u_chk (.*);
bind erm_uxp erm_uxp_kill_chk u_kill_chk (.*);
