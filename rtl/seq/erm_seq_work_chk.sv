// Assertions of the sequencer's work queues
module erm_seq_work_chk
  import erm_pkg::*;
  import erm_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic post_q_push,
    input logic post_q_full,
    input logic wb_push,
    input logic wb_q_full,
    input logic load_push,
    input logic load_q_room,
    input logic early_push,
    input logic early_q_full,
    input logic direct_take,
    input logic post_q_valid,
    input logic load_dead,
    input logic load_ready,
    input logic wb_dead,
    input logic wb_ready
);

  // work queues hold every chunk in flight
  a_post_room :
  assert property (@(posedge clk) disable iff (!rst_n) post_q_push |-> !post_q_full);
  a_wb_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_push |-> !wb_q_full);
  a_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) load_push |-> load_q_room);
  a_early_room :
  assert property (@(posedge clk) disable iff (!rst_n) early_push |-> !early_q_full);

  // a post taken directly never passes a queued one
  a_direct_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) direct_take |-> !post_q_valid);

  // a skipped item never issues
  a_load_dead_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) load_dead |-> !load_ready);
  a_wb_dead_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) wb_dead |-> !wb_ready);

endmodule
