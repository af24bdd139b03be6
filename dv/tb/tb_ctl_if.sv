// Clock and reset seen by the testbench classes
// The classes wait on this clock and drive the reset through the virtual interface.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface tb_ctl_if (
    input logic clk
);
  logic rst_n;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
