rtl/pkt/erm_pkt_rx_chk.sv
rtl/pkt/erm_pkt_rx_bind.sv
