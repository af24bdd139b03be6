+define+ERM_MACROS
rtl/common/erm_fakeram_256x256.sv
rtl/common/erm_fakeram_256x64.sv
rtl/common/erm_fakeram_512x8.sv
rtl/common/erm_fakeram_rf_64x64.sv
rtl/common/erm_fakeram_rf_32x46.sv
