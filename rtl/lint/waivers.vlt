`verilator_config

// The package serves both builds and the testbench, so each build leaves some of its parameters unused.
lint_off -rule UNUSEDPARAM -file "*erm_pkg.sv"

// The synchronizer's flops take the asynchronous reset and release it on the clock by intent.
lint_off -rule SYNCASYNCNET -file "*erm_rst_sync.sv"

// The FP8 fields of payload reads and host writes are used by the widening and narrowing in
// front of these units, and the HPC build has neither.
lint_off -rule UNUSEDSIGNAL -file "*erm_dma_rd_req.sv" -match "*tx_dma_rd*"
lint_off -rule UNUSEDSIGNAL -file "*erm_dma_hostwr.sv" -match "*'beat'*"
lint_off -rule UNUSEDSIGNAL -file "*erm_dma_wb.sv" -match "*'w_plan'*"
