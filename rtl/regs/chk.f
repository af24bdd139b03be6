rtl/regs/erm_regs_chk.sv
rtl/regs/erm_regs_bind.sv
rtl/regs/erm_counters_chk.sv
rtl/regs/erm_counters_bind.sv
rtl/regs/erm_watchdog_chk.sv
rtl/regs/erm_watchdog_bind.sv
