// In-order retire queue of one write client. Bursts enter at AW time, their write responses
// mark them in any order, and they leave in order.
module erm_dma_retire
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        push,
    input  retire_tag_t push_tag,
    output logic        space,
    output retire_idx_t push_idx,

    input logic        mark_valid,
    input retire_idx_t mark_idx,

    output logic        retire_valid,
    output retire_tag_t retire_tag
);

  retire_tag_t                    tag_q  [RETIRE_DEPTH];
  logic        [RETIRE_DEPTH-1:0] done_q;
  logic        [  RETIRE_IDX_W:0] head_q;
  logic        [  RETIRE_IDX_W:0] tail_q;

  assign space = (tail_q - head_q) != (RETIRE_IDX_W + 1)'(RETIRE_DEPTH);
  assign push_idx = tail_q[RETIRE_IDX_W-1:0];
  assign retire_valid = (head_q != tail_q) && done_q[head_q[RETIRE_IDX_W-1:0]];
  assign retire_tag = tag_q[head_q[RETIRE_IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (push) begin
      tag_q[tail_q[RETIRE_IDX_W-1:0]] <= push_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
        done_q[tail_q[RETIRE_IDX_W-1:0]] <= 1'b0;
      end
      if (retire_valid) begin
        head_q <= head_q + 1'b1;
        done_q[head_q[RETIRE_IDX_W-1:0]] <= 1'b0;
      end
      if (mark_valid) begin
        done_q[mark_idx] <= 1'b1;
      end
    end
  end

endmodule
