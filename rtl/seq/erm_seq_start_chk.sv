// Assertions of the sequencer's chunk starts
module erm_seq_start_chk
  import erm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   free_valid,
    input ctx_id_t                free_ctx,
    input logic     [N_PAIRS-1:0] free_buf_mask,
    input pair_id_t               free_slot,
    input logic     [N_PAIRS-1:0] buf_busy_q    [N_CTX],
    input logic     [N_PAIRS-1:0] slot_busy_q   [N_CTX],
    input logic                   grant,
    input ctx_id_t                grant_ctx,
    input chunk_t                 grant_chunk,
    input logic     [N_PAIRS-1:0] grant_buf_mask,
    input logic     [  N_CTX-1:0] ctx_run,
    input logic     [  N_CTX-1:0] ctx_abort,
    input logic                   admit_valid,
    input ctx_id_t                admit_ctx
);

  // last chunk that left each slot, for slots used in the current life
  chunk_t left_chunk[N_CTX][N_PAIRS];
  chunk_t slot_chunk[N_CTX][N_PAIRS];
  logic [N_PAIRS-1:0] slot_used[N_CTX];
  pair_id_t grant_slot;

  assign grant_slot = grant_chunk[PAIR_W-1:0];

  // a chunk gives back only buffers and the slot it holds
  a_free_buffers :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> (free_buf_mask & ~buf_busy_q[free_ctx]) == '0);
  a_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> slot_busy_q[free_ctx][free_slot]);

  // a context that aborts in the grant cycle may still start one chunk
  a_start_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant |-> ctx_run[grant_ctx] || ctx_abort[grant_ctx]);

  // no buffer of the ring is owned by two chunks at once
  a_ring_single_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant |-> (grant_buf_mask & buf_busy_q[grant_ctx]) == '0);

  // chunk c takes its slot only after chunk c - 32 has left it
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !slot_busy_q[grant_ctx][grant_slot]);
  a_slot_after_previous :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant |-> slot_used[grant_ctx][grant_slot] ?
      (left_chunk[grant_ctx][grant_slot] == grant_chunk - chunk_t'(N_PAIRS)) :
      (grant_chunk < chunk_t'(N_PAIRS)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N_CTX; c++) begin
        slot_used[c] <= '0;
      end
    end else begin
      if (free_valid) begin
        left_chunk[free_ctx][free_slot] <= slot_chunk[free_ctx][free_slot];
      end
      if (grant) begin
        slot_used[grant_ctx][grant_slot]  <= 1'b1;
        slot_chunk[grant_ctx][grant_slot] <= grant_chunk;
      end
      if (admit_valid) begin
        slot_used[admit_ctx] <= '0;
      end
    end
  end

endmodule
