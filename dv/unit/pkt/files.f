rtl/pkg/erm_pkg.sv
rtl/common/erm_fifo.sv
rtl/common/erm_pipe_reg.sv
rtl/common/erm_ram_1r1w.sv
rtl/common/erm_rr_arb.sv
rtl/dma/erm_dma_hold_queue.sv
rtl/pkt/erm_pkt_rx_parse.sv
rtl/pkt/erm_pkt_rx.sv
rtl/pkt/erm_pkt_tx_sendq.sv
rtl/pkt/erm_pkt_tx_arb.sv
rtl/pkt/erm_pkt_tx.sv
-f rtl/pkt/chk.f
dv/unit/pkt/tb_pkt_rx.sv
dv/unit/pkt/tb_pkt_tx.sv
