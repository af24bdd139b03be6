// Dead-work assertions of one DMA queue: a dead entry never acts, and the slot of a waiting
// head does not pass through all tag values while the head waits
module erm_dma_dead_chk
  import erm_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    // only the tags of the keys are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_ctx_key_t [N_CTX-1:0] ctx_keys,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     wait_valid,
    input ctx_id_t                  wait_ctx,
    input logic                     wait_pop,
    input logic                     act,
    input logic                     act_dead
);

  int unsigned tags_seen_q;
  logic        waiting_q;
  ctx_id_t     waiting_ctx_q;
  inc_t        tag_q;

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  dead_never_acts :
  assert property (@(posedge clk) disable iff (!rst_n) act |-> !act_dead);
  /* verilator lint_on SYNCASYNCNET */

  // tag changes of the head's slot since it became the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_seen_q <= 0;
      waiting_q   <= 1'b0;
    end else begin
      waiting_q <= wait_valid && !wait_pop;
      if (!waiting_q || (waiting_ctx_q != wait_ctx)) begin
        tags_seen_q <= 0;
      end else if (ctx_keys[wait_ctx].inc != tag_q) begin
        tags_seen_q <= tags_seen_q + 1;
      end
      tag_wrap_while_waiting :
      assert (tags_seen_q < (1 << INC_W) - 1)
      else $error("dma: context %0d passed %0d tags while its entry waited", wait_ctx, tags_seen_q);
    end
  end

  always_ff @(posedge clk) begin
    waiting_ctx_q <= wait_ctx;
    tag_q         <= ctx_keys[wait_ctx].inc;
  end

endmodule
