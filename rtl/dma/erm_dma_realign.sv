// Line realigner for one request at a time. Every output line is {current input, previous
// input} rotated down by the request's shift. A read request drops the output of its first
// input, and a request with flush set adds one trailing line made from its last input alone.
// The request settings are popped with the last output line.
module erm_dma_realign
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     param_valid,
    output logic     param_ready,
    input  realign_t param,

    input  logic  in_valid,
    output logic  in_ready,
    input  line_t in_data,
    input  logic  in_last,

    output logic  out_valid,
    input  logic  out_ready,
    output line_t out_data,
    output logic  out_last,
    output logic  out_cur
);

  logic  have_prev_q;
  logic  flush_q;
  line_t prev_q;
  logic  hold_first;
  logic  in_fire;
  logic  out_fire;
  line_t rotate_cur;

  assign hold_first = param.skip_first && !have_prev_q;

  // the flush line takes no new input, so cur is a don't-care
  assign rotate_cur = flush_q ? prev_q : in_data;

  erm_dma_rotate u_rotate (
      .cur  (rotate_cur),
      .prev (prev_q),
      .shift(param.shift),
      .out  (out_data)
  );

  assign out_valid = param_valid && (flush_q || (in_valid && !hold_first));
  assign out_last = flush_q || (in_last && !param.flush);
  assign out_cur = !flush_q;
  assign in_ready = param_valid && !flush_q && (hold_first || out_ready);
  assign in_fire = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;
  assign param_ready = out_fire && out_last;

  // request state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_prev_q <= 1'b0;
      flush_q     <= 1'b0;
    end else if (flush_q) begin
      if (out_fire) begin
        flush_q     <= 1'b0;
        have_prev_q <= 1'b0;
      end
    end else if (in_fire) begin
      if (in_last) begin
        flush_q     <= param.flush;
        have_prev_q <= param.flush;
      end else begin
        have_prev_q <= 1'b1;
      end
    end
  end

  // previous line
  always_ff @(posedge clk) begin
    if (in_fire) begin
      prev_q <= in_data;
    end
  end

endmodule
