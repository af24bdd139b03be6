[tasks]
ids
place
cover

[options]
ids: mode bmc
ids: depth 30
place: mode bmc
place: depth 30
cover: mode cover
cover: depth 24

[engines]
ids: abc bmc3
place: abc bmc3
cover: smtbmc yices

[script]
!python3 shrink_pkg.py erm_pkg.sv erm_pkg_small.sv DATA_W=16 AXI_MAX_READS=4 ROB_LINES=32 N_CTX=2
!python3 shrink_pkg.py erm_dma_pkg.sv erm_dma_pkg_small.sv HOST_PAGE_BYTES=64 TX_SLOTS=4
ids: read_slang -D IDS erm_pkg_small.sv erm_dma_pkg_small.sv erm_fifo.sv erm_pipe_reg.sv erm_dma_find_first.sv erm_dma_rd_issue.sv erm_dma_rd_resp.sv erm_dma_rd_resp_prop.sv --top erm_dma_rd_resp_prop
place: read_slang -D PLACE erm_pkg_small.sv erm_dma_pkg_small.sv erm_fifo.sv erm_pipe_reg.sv erm_dma_find_first.sv erm_dma_rd_issue.sv erm_dma_rd_resp.sv erm_dma_rd_resp_prop.sv --top erm_dma_rd_resp_prop
cover: read_slang erm_pkg_small.sv erm_dma_pkg_small.sv erm_fifo.sv erm_pipe_reg.sv erm_dma_find_first.sv erm_dma_rd_issue.sv erm_dma_rd_resp.sv erm_dma_rd_resp_prop.sv --top erm_dma_rd_resp_prop
prep -top erm_dma_rd_resp_prop
memory_map
opt -fast

[files]
shrink_pkg.py
../../../rtl/pkg/erm_pkg.sv
../../../rtl/dma/erm_dma_pkg.sv
../../../rtl/common/erm_fifo.sv
../../../rtl/common/erm_pipe_reg.sv
../../../rtl/dma/erm_dma_find_first.sv
../../../rtl/dma/erm_dma_rd_issue.sv
../../../rtl/dma/erm_dma_rd_resp.sv
erm_dma_rd_resp_prop.sv
