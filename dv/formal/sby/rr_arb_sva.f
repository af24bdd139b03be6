rtl/common/erm_rr_arb.sv
dv/formal/sby/erm_rr_arb_sva.sv
dv/formal/sby/erm_rr_arb_sva_bind.sv
dv/formal/sby/tb_rr_arb_sva.sv
