rtl/pkg/erm_pkg.sv
rtl/dma/erm_fp8_widen.sv
rtl/dma/erm_fp8_narrow.sv
rtl/dma/erm_fp8_widen_chk.sv
rtl/dma/erm_fp8_widen_bind.sv
rtl/dma/erm_fp8_narrow_chk.sv
rtl/dma/erm_fp8_narrow_bind.sv
-I include
-I dv/model
dv/model/erm_model.c
dv/unit/fp8/tb_fp8_widen.sv
dv/unit/fp8/tb_fp8_narrow.sv
