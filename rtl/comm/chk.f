rtl/comm/erm_comm_table_chk.sv
rtl/comm/erm_comm_table_bind.sv
