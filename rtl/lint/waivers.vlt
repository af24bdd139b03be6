`verilator_config

// The package serves both builds and the testbench, so each build leaves some of its parameters unused.
lint_off -rule UNUSEDPARAM -file "*erm_pkg.sv"

// The synchronizer's flops take the asynchronous reset and release it on the clock by intent.
lint_off -rule SYNCASYNCNET -file "*erm_rst_sync.sv"
