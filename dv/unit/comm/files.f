rtl/pkg/erm_pkg.sv
rtl/common/erm_fifo.sv
rtl/common/erm_ram_1p.sv
rtl/common/erm_ram_1r1w.sv
rtl/comm/erm_comm_banks.sv
rtl/comm/erm_comm_drain.sv
rtl/comm/erm_comm_pool_users.sv
rtl/comm/erm_comm_state.sv
rtl/comm/erm_comm_table.sv
-f rtl/comm/chk.f
dv/unit/comm/tb_comm.sv
