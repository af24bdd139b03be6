// Clock and reset seen by the testbench classes
interface tb_ctl_if (
    input logic clk
);
  logic rst_n;
endinterface
