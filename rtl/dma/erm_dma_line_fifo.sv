// Line FIFO in a two-port RAM with a two-entry flop queue at the output, so it can pop
// every cycle despite the RAM read latency
module erm_dma_line_fifo #(
    parameter  int unsigned WIDTH = 1024,
    parameter  int unsigned DEPTH = 16,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,

    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,

    output logic [CNT_W-1:0] fill_count
);

  localparam int unsigned OUT_DEPTH = 2;

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] ram_count_q;
  logic             read_q;
  logic             read;
  logic             push;
  logic [WIDTH-1:0] ram_data;
  logic [      1:0] out_count;

  assign push = push_valid && push_ready;
  assign fill_count = ram_count_q + CNT_W'(read_q) + CNT_W'(out_count);
  assign push_ready = (fill_count != CNT_W'(DEPTH));

  // read ahead while the output queue, after this cycle's pop, has room for the data in flight
  assign read = (ram_count_q != '0) &&
      ((2'(read_q) + out_count - 2'(pop_valid && pop_ready)) < 2'(OUT_DEPTH));

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data),
      .rd_en  (read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      read_q      <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push != read) begin
        ram_count_q <= push ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      read_q <= read;
    end
  end

  erm_fifo #(
      .data_t(logic [WIDTH-1:0]),
      .DEPTH (OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_q),
      .push_ready(),
      .push_data (ram_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .fill_count(out_count)
  );

endmodule
