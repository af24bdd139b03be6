rtl/pkg/erm_pkg.sv
rtl/common/erm_ram_1p.sv
rtl/common/erm_ram_1r1w.sv
rtl/common/erm_fifo.sv
rtl/common/erm_shift_fifo.sv
rtl/common/erm_rr_arb.sv
rtl/common/erm_lzc.sv
rtl/alu/erm_alu_fadd.sv
rtl/alu/erm_alu_int.sv
rtl/alu/erm_alu.sv
rtl/alu/erm_alu_chk.sv
rtl/alu/erm_alu_bind.sv
rtl/scratch/erm_scratch_xlate.sv
rtl/scratch/erm_scratch_banks.sv
rtl/scratch/erm_scratch_freelist.sv
rtl/scratch/erm_scratch.sv
rtl/scratch/erm_combine_operand.sv
rtl/scratch/erm_combine.sv
-f rtl/scratch/chk.f
dv/unit/scratch/tb_alu_sum.sv
dv/unit/scratch/tb_scratch.sv
dv/unit/scratch/tb_combine.sv
dv/unit/scratch/tb_combine_scratch.sv
dv/unit/scratch/tb_combine_alu.sv
