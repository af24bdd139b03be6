rtl/pkg/erm_pkg.sv
rtl/common/erm_fifo.sv
rtl/common/erm_ram_1r1w.sv
rtl/common/erm_rr_arb.sv
rtl/cq/erm_cq_moderation.sv
rtl/cq/erm_cq_writer.sv
-f rtl/cq/chk.f
dv/unit/cq/tb_cq.sv
