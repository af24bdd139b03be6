rtl/dma/erm_dma_chk.sv
rtl/dma/erm_dma_dead_chk.sv
rtl/dma/erm_dma_busy_chk.sv
rtl/dma/erm_dma_stage_chk.sv
rtl/dma/erm_dma_rd_req_chk.sv
rtl/dma/erm_dma_bind.sv
rtl/dma/erm_dma_cq_beat_track.sv
rtl/dma/erm_dma_cq_chk.sv
rtl/dma/erm_dma_cq_bind.sv
rtl/dma/erm_dma_wr_chk.sv
rtl/dma/erm_dma_wr_bind.sv
rtl/dma/erm_dma_rd_issue_chk.sv
rtl/dma/erm_dma_rd_issue_bind.sv
rtl/dma/erm_dma_hold_queue_chk.sv
rtl/dma/erm_dma_hold_queue_bind.sv
