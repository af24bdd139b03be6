rtl/scratch/erm_scratch_chk.sv
rtl/scratch/erm_scratch_bind.sv
rtl/scratch/erm_scratch_banks_chk.sv
rtl/scratch/erm_scratch_banks_bind.sv
rtl/scratch/erm_scratch_xlate_chk.sv
rtl/scratch/erm_scratch_xlate_bind.sv
rtl/scratch/erm_scratch_freelist_chk.sv
rtl/scratch/erm_scratch_freelist_bind.sv
rtl/scratch/erm_combine_chk.sv
rtl/scratch/erm_combine_bind.sv
rtl/scratch/erm_combine_operand_chk.sv
rtl/scratch/erm_combine_operand_bind.sv
