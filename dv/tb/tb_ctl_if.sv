// Clock and reset seen by the testbench classes
// The classes wait on this clock and drive the reset through the virtual interface.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface tb_ctl_if (
    input logic clk
);
  logic rst_n;

  // reset of single engines, ANDed with rst_n; one bit per engine copy
  logic [7:0] engine_rst_n;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
