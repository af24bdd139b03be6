// Assertions of the sequencer's pair scheduler
module erm_seq_sched_chk
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dma_seq_load_done_valid,
    input logic load_direct,
    input logic load_evt_room,
    input logic dma_seq_wb_done_valid,
    input logic wb_direct,
    input logic wb_evt_room,
    input logic uxp_seq_pair_done_valid,
    input logic pair_direct,
    input logic pair_evt_room,
    input logic pair_overrun
);

  // event queues never overflow
  a_load_evt_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_seq_load_done_valid && !load_direct |-> load_evt_room);
  a_wb_evt_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_seq_wb_done_valid && !wb_direct |-> wb_evt_room);
  a_pair_evt_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    uxp_seq_pair_done_valid && !pair_direct |-> pair_evt_room);

  // no pair done reaches a chunk that has no pair open
  a_pair_count :
  assert property (@(posedge clk) disable iff (!rst_n) !pair_overrun);

endmodule
