rtl/common/erm_fakeram_rf_64x64.sv
rtl/common/erm_fakeram_rf_32x46.sv
-f dv/unit/sq/files.f
