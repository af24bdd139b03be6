[tasks]
order
cover

[options]
order: mode bmc
order: depth 20
cover: mode cover
cover: depth 30

[engines]
order: abc bmc3
cover: smtbmc yices

[script]
!python3 shrink_pkg.py erm_pkg.sv erm_pkg_small.sv DATA_W=16 AXI_MAX_READS=4 ROB_LINES=32 N_CTX=2
!python3 shrink_pkg.py erm_dma_pkg.sv erm_dma_pkg_small.sv HOST_PAGE_BYTES=64 ROB_TX_MAX_BLOCKS=3 ROB_FETCH_MAX_BLOCKS=2 TX_SLOTS=4
order: read_slang -D ORDER -D DATA erm_pkg_small.sv erm_dma_pkg_small.sv erm_fifo.sv erm_pipe_reg.sv erm_rr_arb.sv erm_ram_1p.sv erm_dma_find_first.sv erm_dma_rd_req.sv erm_dma_rd_issue.sv erm_dma_rd_resp.sv erm_dma_rob.sv erm_dma_rob_rd.sv erm_dma_rob_prop.sv --top erm_dma_rob_prop
prep -top erm_dma_rob_prop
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
../../../rtl/dma/erm_dma_find_first.sv
../../../rtl/dma/erm_dma_rd_req.sv
../../../rtl/dma/erm_dma_rd_issue.sv
../../../rtl/dma/erm_dma_rd_resp.sv
../../../rtl/dma/erm_dma_rob.sv
../../../rtl/dma/erm_dma_rob_rd.sv
erm_dma_rob_prop.sv
