// Assertions of the sequencer's counter port
module erm_seq_cpl_chk
  import erm_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         pipe_go,
    input logic         late_go,
    input erm_cnt_evt_t late_head,
    input logic         late_lost,
    input erm_cnt_evt_t seq_cnt_evt
);

  erm_cnt_evt_t late_head_q;

  // every late peer abort finds room
  seq_cpl_late_room :
  assert property (@(posedge clk) disable iff (!rst_n) !late_lost)
  else $error("seq counter port: a late peer abort found its holding register full");

  // a completion is counted in the next cycle
  seq_cpl_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_go |=> seq_cnt_evt.valid &&
      ((seq_cnt_evt.idx == CNT_COMPLETION) || (seq_cnt_evt.idx == CNT_ABORT)));

  // a late peer abort leaves in a cycle without a completion
  always_ff @(posedge clk) begin
    late_head_q <= late_head;
  end

  seq_cpl_late_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_go |=> seq_cnt_evt.valid && (seq_cnt_evt.comm == late_head_q.comm) &&
      (seq_cnt_evt.idx == late_head_q.idx));

endmodule
