// Host memory port of one engine
// Every port is carried, the classes drive them through virtual interfaces, and a test may
// leave some of them unread.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface tb_axi_if
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic  [ AXI_ID_W-1:0] awid;
  addr_t                 awaddr;
  logic  [AXI_LEN_W-1:0] awlen;
  logic  [          2:0] awsize;
  logic  [          1:0] awburst;
  logic                  awvalid;
  logic                  awready;
  line_t                 wdata;
  keep_t                 wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic  [ AXI_ID_W-1:0] bid;
  logic  [          1:0] bresp;
  logic                  bvalid;
  logic                  bready;
  logic  [ AXI_ID_W-1:0] arid;
  addr_t                 araddr;
  logic  [AXI_LEN_W-1:0] arlen;
  logic  [          2:0] arsize;
  logic  [          1:0] arburst;
  logic                  arvalid;
  logic                  arready;
  logic  [ AXI_ID_W-1:0] rid;
  line_t                 rdata;
  logic  [          1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
