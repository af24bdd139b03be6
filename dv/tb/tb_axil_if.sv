// Register port of one engine
// Every port is carried, the classes drive them through virtual interfaces, and a test may
// leave some of them unread.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface tb_axil_if
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic                   awvalid;
  logic                   awready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [            3:0] wstrb;
  logic                   wvalid;
  logic                   wready;
  logic [            1:0] bresp;
  logic                   bvalid;
  logic                   bready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [            1:0] rresp;
  logic                   rvalid;
  logic                   rready;
  logic [       N_CQ-1:0] irq;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
