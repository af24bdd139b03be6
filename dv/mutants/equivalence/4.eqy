[gold]
read_slang gold/pkg/erm_pkg.sv gold/common/erm_lzc.sv gold/alu/erm_alu_fadd.sv dv/mutants/equivalence/erm_alu_fadd_lanes.sv --top erm_alu_fadd_lanes
prep -top erm_alu_fadd_lanes

[gate]
read_slang rtl/pkg/erm_pkg.sv rtl/common/erm_lzc.sv rtl/alu/erm_alu_fadd.sv dv/mutants/equivalence/erm_alu_fadd_lanes.sv --top erm_alu_fadd_lanes
prep -top erm_alu_fadd_lanes

[match *]
nodefault
gold-match *_q*
gold-match *_result
gold-match in_*
gold-match clk
gold-match rst_n

[strategy sat]
use sat
depth 5
