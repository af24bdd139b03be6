// Flop FIFO whose head entry sits in a register of its own, so the head and its valid leave
// flops with no read mux after them. It holds and hands out exactly what erm_fifo of the same
// depth would, in the same cycles.
module erm_dma_head_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned BODY_CNT_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push_valid,
    output logic              push_ready,
    input  data_t             push_data,
    output logic              pop_valid,
    input  logic              pop_ready,
    output data_t             pop_data,
    output logic  [CNT_W-1:0] fill_count
);

  logic                   head_valid_q;
  data_t                  head_q;
  logic                   body_valid;
  logic                   body_ready;
  data_t                  body_head;
  logic  [BODY_CNT_W-1:0] body_count;
  logic                   head_load;
  logic                   push_fire;
  logic                   push_body;

  assign pop_valid  = head_valid_q;
  assign pop_data   = head_q;
  assign fill_count = CNT_W'(head_valid_q) + CNT_W'(body_count);

  // the body is never filled past an empty head, so its fullness is the whole queue's
  assign push_ready = body_ready;
  assign push_fire  = push_valid && push_ready;
  assign head_load  = !head_valid_q || pop_ready;
  assign push_body  = push_fire && !(head_load && !body_valid);

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_fifo #(
      .data_t(data_t),
      .DEPTH (DEPTH - 1)
  ) u_body (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_body),
      .push_ready(body_ready),
      .push_data (push_data),
      .pop_valid (body_valid),
      .pop_ready (head_load),
      .pop_data  (body_head),
      .fill_count(body_count)
  );

  // head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= body_valid || push_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= body_valid ? body_head : push_data;
    end
  end

endmodule
