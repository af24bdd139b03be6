rtl/pkg/erm_pkg.sv
rtl/common/erm_fifo.sv
rtl/common/erm_ram_1r1w.sv
rtl/common/erm_ram_1p.sv
rtl/common/erm_rr_arb.sv
rtl/uxp/erm_uxp_retry.sv
rtl/uxp/erm_uxp_release.sv
rtl/uxp/erm_uxp_pairs.sv
rtl/uxp/erm_uxp_match.sv
rtl/uxp/erm_uxp_steer.sv
rtl/uxp/erm_uxp_replay.sv
rtl/uxp/erm_uxp_pool.sv
rtl/uxp/erm_uxp.sv
-f rtl/uxp/chk.f
+incdir+dv/unit/uxp
dv/unit/uxp/tb_uxp.sv
dv/unit/uxp/tb_uxp_pairs.sv
