// One-port RAM wrapper: one read or one write per cycle, read data after one cycle
module erm_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              req_en,
    input  logic              req_we,
    input  logic [ADDR_W-1:0] req_addr,
    input  logic [ WIDTH-1:0] req_wdata,
    output logic [ WIDTH-1:0] rsp_rdata
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (req_en && req_we) begin
      mem_q[req_addr] <= req_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (req_en && !req_we) begin
      rsp_rdata <= mem_q[req_addr];
    end
  end

endmodule
