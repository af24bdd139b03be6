// Packet builder checker binding
bind erm_pkt_tx erm_pkt_tx_chk u_chk (.*);
bind erm_pkt_tx erm_pkt_tx_stage_chk u_stage_chk (.*);
