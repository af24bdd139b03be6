rtl/pkg/erm_pkg.sv
rtl/common/erm_fifo.sv
rtl/common/erm_rr_arb.sv
rtl/common/erm_ram_1p.sv
rtl/regs/erm_regs_queues.sv
rtl/regs/erm_regs.sv
rtl/regs/erm_counters_cache.sv
rtl/regs/erm_counters.sv
rtl/regs/erm_watchdog.sv
-f rtl/regs/chk.f
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_counters.sv
dv/unit/regs/tb_watchdog.sv
