rtl/pkg/erm_pkg.sv
rtl/common/erm_lzc.sv
rtl/alu/erm_alu_fadd.sv
rtl/alu/erm_alu_int.sv
rtl/alu/erm_alu.sv
rtl/alu/erm_alu_chk.sv
rtl/alu/erm_alu_bind.sv
dv/unit/alu/tb_alu_model_pkg.sv
dv/unit/alu/tb_alu.sv
