rtl/alu/erm_alu_chk.sv
rtl/alu/erm_alu_bind.sv
