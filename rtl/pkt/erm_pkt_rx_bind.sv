// Receive parser checker binding
bind erm_pkt_rx erm_pkt_rx_chk u_chk (.*);
