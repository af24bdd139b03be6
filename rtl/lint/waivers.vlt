`verilator_config

// The package serves both builds and the testbench, so each build leaves some of its parameters unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/erm_pkg.sv"
