[gold]
read_slang gold/pkg/erm_pkg.sv gold/common/erm_fifo.sv gold/common/erm_pipe_reg.sv gold/common/erm_rr_arb.sv gold/pkt/erm_pkt_tx_sendq.sv gold/pkt/erm_pkt_tx_arb.sv gold/pkt/erm_pkt_tx.sv dv/mutants/equivalence/erm_pkt_tx_done_read.sv --top erm_pkt_tx_done_read
prep -flatten -top erm_pkt_tx_done_read
memory_map
splitcells
splitnets -driver
opt_clean -purge
opt -full

[gate]
read_slang rtl/pkg/erm_pkg.sv rtl/common/erm_fifo.sv rtl/common/erm_pipe_reg.sv rtl/common/erm_rr_arb.sv rtl/pkt/erm_pkt_tx_sendq.sv rtl/pkt/erm_pkt_tx_arb.sv rtl/pkt/erm_pkt_tx.sv dv/mutants/equivalence/erm_pkt_tx_done_read.sv --top erm_pkt_tx_done_read
prep -flatten -top erm_pkt_tx_done_read
memory_map
splitcells
splitnets -driver
opt_clean -purge
opt -full

# The send-done payload, its valid and the output handshake that loads them are proved
# together, so none of them is a cut point.
[match erm_pkt_tx_done_read]
gold-nomatch u_tx.u_out_reg.out_fire*
gate-nomatch u_tx.u_out_reg.out_fire*
gold-nomatch u_tx.tx_uxp_send_done*
gate-nomatch u_tx.tx_uxp_send_done*
gold-nomatch send_done
gate-nomatch send_done
gold-nomatch send_done_valid
gate-nomatch send_done_valid

[strategy sat]
use sat
depth 5
