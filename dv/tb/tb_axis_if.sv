// One direction of an engine's transport port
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
