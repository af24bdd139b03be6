// Read reorder buffer in two one-port banks of 512 lines, even lines in bank 0. An R write takes
// its bank for the cycle. Each bank then serves one client read, host-packet reads first
// because a started packet must not pause, and fetch and load reads alternate.
module erm_dma_rob
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      wr_valid,
    input logic      wr_bank,
    input rob_addr_t wr_addr,
    input line_t     wr_data,

    input  logic      [RD_CLIENTS-1:0][ROB_BANKS-1:0] rd_req,
    input  rob_addr_t [RD_CLIENTS-1:0][ROB_BANKS-1:0] rd_addr,
    output logic      [RD_CLIENTS-1:0][ROB_BANKS-1:0] rd_gnt,
    output line_t     [ ROB_BANKS-1:0]                rd_data
);

  logic [ROB_BANKS-1:0] fetch_first_q;

  for (genvar b = 0; b < ROB_BANKS; b++) begin : g_bank
    logic      bank_write;
    logic      tx_gnt;
    logic      fetch_gnt;
    logic      load_gnt;
    logic      req_en;
    rob_addr_t req_addr;

    assign bank_write = wr_valid && (wr_bank == 1'(b));
    assign tx_gnt = !bank_write && rd_req[RDC_TX][b];
    assign fetch_gnt = !bank_write && !rd_req[RDC_TX][b] && rd_req[RDC_FETCH][b] &&
        (fetch_first_q[b] || !rd_req[RDC_LOAD][b]);
    assign load_gnt = !bank_write && !rd_req[RDC_TX][b] && rd_req[RDC_LOAD][b] && !fetch_gnt;

    assign rd_gnt[RDC_TX][b] = tx_gnt;
    assign rd_gnt[RDC_FETCH][b] = fetch_gnt;
    assign rd_gnt[RDC_LOAD][b] = load_gnt;

    always_comb begin
      req_addr = wr_addr;
      if (tx_gnt) begin
        req_addr = rd_addr[RDC_TX][b];
      end else if (fetch_gnt) begin
        req_addr = rd_addr[RDC_FETCH][b];
      end else if (load_gnt) begin
        req_addr = rd_addr[RDC_LOAD][b];
      end
    end

    assign req_en = bank_write || tx_gnt || fetch_gnt || load_gnt;

    erm_ram_1p #(
        .WIDTH(DATA_W),
        .DEPTH(ROB_BANK_DEPTH)
    ) u_ram (
        .clk      (clk),
        .req_en   (req_en),
        .req_we   (bank_write),
        .req_addr (req_addr),
        .req_wdata(wr_data),
        .rsp_rdata(rd_data[b])
    );

    // fetch and load alternate on contention
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_first_q[b] <= 1'b0;
      end else if (rd_req[RDC_FETCH][b] && rd_req[RDC_LOAD][b] && (fetch_gnt || load_gnt)) begin
        fetch_first_q[b] <= load_gnt;
      end
    end
  end

endmodule
