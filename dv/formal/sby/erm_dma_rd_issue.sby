[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
!python3 shrink_pkg.py erm_pkg.sv erm_pkg_small.sv ROB_LINES=32 AXI_MAX_READS=4
read_slang erm_pkg_small.sv erm_dma_pkg.sv erm_fifo.sv erm_pipe_reg.sv erm_dma_find_first.sv erm_dma_rd_issue.sv erm_dma_rd_issue_prop.sv --top erm_dma_rd_issue_prop
prep -top erm_dma_rd_issue_prop

[files]
shrink_pkg.py
../../../rtl/pkg/erm_pkg.sv
../../../rtl/dma/erm_dma_pkg.sv
../../../rtl/common/erm_fifo.sv
../../../rtl/common/erm_pipe_reg.sv
../../../rtl/dma/erm_dma_find_first.sv
../../../rtl/dma/erm_dma_rd_issue.sv
erm_dma_rd_issue_prop.sv
