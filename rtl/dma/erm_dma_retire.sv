// In-order retire queue of one write client. Bursts enter at AW time, their write responses
// mark them in any order, and they leave in order. A burst that never went out enters marked,
// an error response is kept with its burst, and the owner may hold the head.
module erm_dma_retire
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        push,
    input  retire_tag_t push_tag,
    input  logic        push_done,
    output logic        space,
    output retire_idx_t push_idx,

    input  logic        mark_valid,
    input  retire_idx_t mark_idx,
    input  logic        mark_err,
    output ctx_id_t     mark_ctx,

    input  logic        retire_hold,
    output logic        retire_valid,
    output retire_tag_t retire_tag,
    output logic        retire_err
);

  retire_tag_t                    tag_q  [RETIRE_DEPTH];
  logic        [RETIRE_DEPTH-1:0] done_q;
  logic        [RETIRE_DEPTH-1:0] err_q;
  logic        [  RETIRE_IDX_W:0] head_q;
  logic        [  RETIRE_IDX_W:0] tail_q;

  assign space = (tail_q - head_q) != (RETIRE_IDX_W + 1)'(RETIRE_DEPTH);
  assign push_idx = tail_q[RETIRE_IDX_W-1:0];
  assign retire_valid = (head_q != tail_q) && done_q[head_q[RETIRE_IDX_W-1:0]] && !retire_hold;
  assign retire_tag = tag_q[head_q[RETIRE_IDX_W-1:0]];
  assign retire_err = err_q[head_q[RETIRE_IDX_W-1:0]];
  assign mark_ctx = tag_q[mark_idx].done.ctx;

  always_ff @(posedge clk) begin
    if (push) begin
      tag_q[tail_q[RETIRE_IDX_W-1:0]] <= push_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
      err_q  <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
        done_q[tail_q[RETIRE_IDX_W-1:0]] <= push_done;
        err_q[tail_q[RETIRE_IDX_W-1:0]] <= 1'b0;
      end
      if (retire_valid) begin
        head_q <= head_q + 1'b1;
        done_q[head_q[RETIRE_IDX_W-1:0]] <= 1'b0;
      end
      if (mark_valid) begin
        done_q[mark_idx] <= 1'b1;
        err_q[mark_idx]  <= mark_err;
      end
    end
  end

endmodule
