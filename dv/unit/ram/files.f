+define+ERM_MACROS
rtl/common/erm_fakeram_256x256.sv
rtl/common/erm_fakeram_256x64.sv
rtl/common/erm_fakeram_512x8.sv
rtl/common/erm_fakeram_rf_64x64.sv
rtl/common/erm_fakeram_rf_32x46.sv
rtl/common/erm_ram_1p.sv
rtl/common/erm_ram_1r1w.sv
dv/unit/ram/tb_ram_1p_check.sv
dv/unit/ram/tb_ram_1r1w_check.sv
dv/unit/ram/tb_ram.sv
