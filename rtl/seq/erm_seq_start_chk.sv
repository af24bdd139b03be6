// Assertions of the sequencer's unit starts
module erm_seq_start_chk
  import erm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  free_valid,
    input ctx_id_t               free_ctx,
    input logic    [N_PAIRS-1:0] free_buf_mask,
    input logic    [N_PAIRS-1:0] free_slot_mask,
    input logic    [N_PAIRS-1:0] buf_busy_q    [N_CTX],
    input logic    [N_PAIRS-1:0] slot_busy_q   [N_CTX],
    input logic                  grant,
    input ctx_id_t               grant_ctx,
    input logic    [  N_CTX-1:0] ctx_run,
    input logic    [  N_CTX-1:0] ctx_abort
);

  // a unit gives back only buffers and slots it holds
  a_free_buffers :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> (free_buf_mask & ~buf_busy_q[free_ctx]) == '0);
  a_free_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> (free_slot_mask & ~slot_busy_q[free_ctx]) == '0);

  // a context that aborts in the grant cycle may still start one unit
  a_start_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant |-> ctx_run[grant_ctx] || ctx_abort[grant_ctx]);

endmodule
