rtl/pkg/erm_pkg.sv
rtl/common/erm_ram_1p.sv
rtl/common/erm_ram_1r1w.sv
rtl/common/erm_fifo.sv
rtl/common/erm_pipe_reg.sv
rtl/common/erm_rr_arb.sv
rtl/dma/erm_dma_pkg.sv
rtl/dma/erm_dma_find_first.sv
rtl/common/erm_shift_fifo.sv
rtl/dma/erm_dma_rotate.sv
rtl/dma/erm_dma_realign.sv
rtl/dma/erm_dma_line_fifo.sv
rtl/dma/erm_dma_retire.sv
rtl/dma/erm_dma_rd_req.sv
rtl/dma/erm_dma_rd_issue.sv
rtl/dma/erm_dma_hold_queue.sv
rtl/dma/erm_dma_rd_resp.sv
rtl/dma/erm_dma_rob.sv
rtl/dma/erm_dma_rob_rd.sv
rtl/dma/erm_dma_fetch_path.sv
rtl/dma/erm_dma_load_path.sv
rtl/dma/erm_dma_tx_path.sv
rtl/dma/erm_dma_wb.sv
rtl/dma/erm_dma_hostwr.sv
rtl/dma/erm_dma_cq.sv
rtl/dma/erm_dma_err.sv
rtl/dma/erm_dma_wr.sv
rtl/dma/erm_dma.sv
rtl/dma/erm_dma_busy.sv
rtl/dma/erm_dma_chk.sv
rtl/dma/erm_dma_dead_chk.sv
rtl/dma/erm_dma_busy_chk.sv
rtl/dma/erm_dma_rd_req_chk.sv
rtl/dma/erm_dma_stage_chk.sv
rtl/dma/erm_dma_bind.sv
rtl/dma/erm_dma_rd_issue_chk.sv
rtl/dma/erm_dma_rd_issue_bind.sv
dv/unit/dma/tb_dma_host_mem.sv
dv/unit/dma/tb_dma_scratch.sv
dv/unit/dma/tb_dma_bench.sv
dv/unit/dma/tb_dma.sv
dv/unit/dma/tb_dma_bw.sv
dv/unit/dma/tb_dma_txflood.sv
dv/unit/dma/tb_dma_interleave.sv
dv/unit/dma/tb_dma_reset.sv
dv/unit/dma/tb_dma_errors.sv
dv/unit/dma/tb_dma_shares.sv
rtl/dma/erm_dma_hold_queue_chk.sv
rtl/dma/erm_dma_wr_chk.sv
rtl/dma/erm_dma_wr_bind.sv
rtl/dma/erm_dma_hold_queue_bind.sv
