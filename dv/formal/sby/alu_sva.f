rtl/pkg/erm_pkg.sv
rtl/common/erm_lzc.sv
rtl/alu/erm_alu_fadd.sv
rtl/alu/erm_alu_int.sv
rtl/alu/erm_alu.sv
dv/formal/sby/erm_alu_sva.sv
dv/formal/sby/erm_alu_sva_bind.sv
dv/formal/sby/tb_alu_sva.sv
