// One direction of an engine's transport port
// Every port is carried, the classes drive them through virtual interfaces, and a test may
// leave some of them unread.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface tb_axis_if
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  line_t   tdata;
  keep_t   tkeep;
  logic    tlast;
  handle_t tuser;
  logic    tvalid;
  logic    tready;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
