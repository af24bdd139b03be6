rtl/pkg/erm_pkg.sv
rtl/common/erm_fifo.sv
rtl/common/erm_rr_arb.sv
rtl/common/erm_wrr_arb.sv
rtl/common/erm_pipe_reg.sv
rtl/common/erm_ram_1r1w.sv
rtl/sq/erm_sq_stage.sv
rtl/sq/erm_sq_fetch.sv
-f rtl/sq/chk.f
dv/unit/sq/tb_sq.sv
