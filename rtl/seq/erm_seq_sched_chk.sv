// Assertions of the sequencer's pair scheduler and work queues
module erm_seq_sched_chk
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dma_seq_load_done_valid,
    input logic load_evt_room,
    input logic dma_seq_wb_done_valid,
    input logic wb_evt_room,
    input logic uxp_seq_pair_done_valid,
    input logic pair_evt_room,
    input logic post_push,
    input logic post_q_full,
    input logic wb_push,
    input logic wb_q_full,
    input logic load_push,
    input logic load_q_room
);

  // event queues never overflow
  a_load_evt_room :
  assert property (@(posedge clk) disable iff (!rst_n) dma_seq_load_done_valid |-> load_evt_room);
  a_wb_evt_room :
  assert property (@(posedge clk) disable iff (!rst_n) dma_seq_wb_done_valid |-> wb_evt_room);
  a_pair_evt_room :
  assert property (@(posedge clk) disable iff (!rst_n) uxp_seq_pair_done_valid |-> pair_evt_room);

  // work queues hold every chunk in flight
  a_post_room :
  assert property (@(posedge clk) disable iff (!rst_n) post_push |-> !post_q_full);
  a_wb_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_push |-> !wb_q_full);
  a_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) load_push |-> load_q_room);

endmodule
