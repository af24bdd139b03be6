[tasks]
hpc
ai
cover

[options]
hpc: mode prove
ai: mode prove
cover: mode cover
cover: depth 12

[engines]
hpc: abc pdr
ai: abc pdr
cover: smtbmc yices

[script]
hpc: read_slang erm_pkg.sv erm_lzc.sv erm_alu_fadd.sv erm_alu_int.sv erm_alu.sv erm_alu_prop.sv --top erm_alu_prop
cover: read_slang erm_pkg.sv erm_lzc.sv erm_alu_fadd.sv erm_alu_int.sv erm_alu.sv erm_alu_prop.sv --top erm_alu_prop
ai: read_slang -D ERM_BUILD_AI erm_pkg.sv erm_lzc.sv erm_alu_fadd.sv erm_alu_int.sv erm_alu.sv erm_alu_prop.sv --top erm_alu_prop
prep -top erm_alu_prop

[files]
../../../rtl/pkg/erm_pkg.sv
../../../rtl/common/erm_lzc.sv
../../../rtl/alu/erm_alu_fadd.sv
../../../rtl/alu/erm_alu_int.sv
../../../rtl/alu/erm_alu.sv
erm_alu_prop.sv
