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
