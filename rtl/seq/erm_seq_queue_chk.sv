// Assertions of the sequencer's work queue
module erm_seq_queue_chk (
    input logic clk,
    input logic rst_n,
    input logic head_push,
    input logic head_push_ready,
    input logic push_valid,
    input logic full
);

  a_head_room :
  assert property (@(posedge clk) disable iff (!rst_n) head_push |-> head_push_ready);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !full);

endmodule
