[tasks]
order
cover

[options]
order: mode bmc
order: depth 19
cover: mode cover
cover: depth 20

[engines]
order: smtbmc bitwuzla
cover: smtbmc yices

[script]
!python3 shrink_pkg.py erm_pkg.sv erm_pkg_small.sv DATA_W=16 AXI_MAX_READS=2 ROB_LINES=16 N_CTX=2
!python3 shrink_pkg.py erm_dma_pkg.sv erm_dma_pkg_small.sv HOST_PAGE_BYTES=64 ROB_FETCH_MAX_BLOCKS=2 ROB_SHARED_BLOCKS=2 ROB_HALF_BLOCKS=2 TX_SLOTS=2
read_slang erm_pkg_small.sv erm_dma_pkg_small.sv erm_fifo.sv erm_pipe_reg.sv erm_rr_arb.sv erm_ram_1p.sv erm_ram_1r1w.sv erm_dma_find_first.sv erm_shift_fifo.sv erm_dma_rd_req.sv erm_dma_rd_issue.sv erm_dma_hold_queue.sv erm_dma_rd_resp.sv erm_dma_rob.sv erm_dma_rob_rd.sv erm_dma_rob_prop.sv --top erm_dma_rob_prop
prep -top erm_dma_rob_prop
# flop arrays, so the buffer RAM is not a memory cell that the SMT back end sees as a loop
memory_map
opt -fast

[files]
shrink_pkg.py
../../../rtl/pkg/erm_pkg.sv
../../../rtl/dma/erm_dma_pkg.sv
../../../rtl/common/erm_fifo.sv
../../../rtl/common/erm_pipe_reg.sv
../../../rtl/common/erm_rr_arb.sv
../../../rtl/common/erm_ram_1p.sv
../../../rtl/common/erm_ram_1r1w.sv
../../../rtl/dma/erm_dma_find_first.sv
../../../rtl/common/erm_shift_fifo.sv
../../../rtl/dma/erm_dma_rd_req.sv
../../../rtl/dma/erm_dma_rd_issue.sv
../../../rtl/dma/erm_dma_hold_queue.sv
../../../rtl/dma/erm_dma_rd_resp.sv
../../../rtl/dma/erm_dma_rob.sv
../../../rtl/dma/erm_dma_rob_rd.sv
erm_dma_rob_prop.sv
