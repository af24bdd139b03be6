rtl/pkt/erm_pkt_rx_chk.sv
rtl/pkt/erm_pkt_rx_bind.sv
rtl/pkt/erm_pkt_tx_chk.sv
rtl/pkt/erm_pkt_tx_stage_chk.sv
rtl/pkt/erm_pkt_tx_bind.sv
