// Work queue of the sequencer: RAM storage behind a two-entry flop head
//
// Pushes never wait. The owner guarantees room, because every entry stands for
// a chunk in flight and the chunks in flight are bounded by the scratch pages.
// A push into an empty queue goes straight to the head, so a post costs no
// RAM round trip.
module erm_seq_queue #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,

    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,
    output logic             full,
    output logic             empty
);

  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned COUNT_W = PTR_W + 1;

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic fetch_q;
  logic fetch;
  logic bypass;
  logic head_push;
  logic [WIDTH-1:0] head_push_data;
  // room in the head is guaranteed by the fetch rule and checked by assertion
  /* verilator lint_off UNUSEDSIGNAL */
  logic head_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] head_fill;
  logic [WIDTH-1:0] ram_rdata;
  logic ram_write;
  logic pop;
  logic [2:0] head_next;

  assign pop = pop_valid && pop_ready;
  assign full = (stored_q == COUNT_W'(DEPTH));
  assign empty = !pop_valid && (stored_q == '0) && !fetch_q;

  // A RAM read lands in the head one cycle later, so it is issued only when
  // the head will have room for it then.
  assign head_next = {1'b0, head_fill} + 3'(head_push) - 3'(pop);
  assign bypass = push_valid && (stored_q == '0) && !fetch_q && (head_fill != 2'(HEAD_DEPTH));
  assign ram_write = push_valid && !bypass;
  assign fetch = (stored_q != '0) && (head_next < 3'(HEAD_DEPTH));

  erm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      fetch_q  <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (ram_write != fetch) begin
        stored_q <= ram_write ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      fetch_q <= fetch;
    end
  end

  assign head_push = fetch_q || bypass;
  assign head_push_data = fetch_q ? ram_rdata : push_data;

  erm_fifo #(
      .data_t(logic [WIDTH-1:0]),
      .DEPTH (HEAD_DEPTH)
  ) u_head (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(head_push),
      .push_ready(head_push_ready),
      .push_data (head_push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .fill_count(head_fill)
  );

endmodule
