rtl/pkg/erm_pkg.sv
rtl/dma/erm_dma_pkg.sv
rtl/common/erm_fifo.sv
rtl/dma/erm_fp8_widen.sv
rtl/dma/erm_fp8_narrow.sv
rtl/dma/erm_dma_fp8_load.sv
rtl/dma/erm_dma_fp8_tx.sv
rtl/dma/erm_dma_fp8_wb.sv
rtl/dma/erm_dma_fp8_hostwr.sv
rtl/dma/erm_fp8_widen_chk.sv
rtl/dma/erm_fp8_widen_bind.sv
rtl/dma/erm_fp8_narrow_chk.sv
rtl/dma/erm_fp8_narrow_bind.sv
rtl/dma/erm_dma_fp8_load_chk.sv
rtl/dma/erm_dma_fp8_load_bind.sv
rtl/dma/erm_dma_fp8_tx_chk.sv
rtl/dma/erm_dma_fp8_tx_bind.sv
rtl/dma/erm_dma_fp8_wb_chk.sv
rtl/dma/erm_dma_fp8_wb_bind.sv
rtl/dma/erm_dma_fp8_hostwr_chk.sv
rtl/dma/erm_dma_fp8_hostwr_bind.sv
+incdir+include
+incdir+dv/model
+incdir+dv/unit/fp8
dv/model/erm_model.c
dv/unit/fp8/tb_fp8_widen.sv
dv/unit/fp8/tb_fp8_narrow.sv
dv/unit/fp8/tb_dma_fp8_load.sv
dv/unit/fp8/tb_dma_fp8_tx.sv
dv/unit/fp8/tb_dma_fp8_wb.sv
dv/unit/fp8/tb_dma_fp8_hostwr.sv
