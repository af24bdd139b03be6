// Receive parser assertions
module erm_pkt_rx_chk
  import erm_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     all_rx_init_done,
    input logic                     s_axis_rx_tready,
    input logic                     rx_uxp_beat_valid,
    input logic                     uxp_rx_beat_ready,
    input erm_rx_beat_t             rx_uxp_beat,
    input logic                     rx_tx_ctl_valid,
    input logic                     tx_rx_ctl_ready,
    input erm_ctl_pkt_t             rx_tx_ctl,
    input logic                     beat_push,
    input logic                     side_push_ready,
    input logic                     line_push_ready,
    input logic                     ctl_push_ready,
    input logic                     ctl_push,
    input logic                     valid_q2,
    input logic                     first_q2,
    input logic                     hdr_malformed_q2,
    input logic         [N_CTX-1:0] ctx_match_q2,
    input logic                     hdr_forward,
    input rx_class_e                hdr_class,
    // only the valid bit of an event is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_cnt_evt_t             cnt_next
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Assertions sample the reset synchronously, which lint would read as a mixed reset net.
  /* verilator lint_off SYNCASYNCNET */

  // handshakes
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_uxp_beat_valid && !uxp_rx_beat_ready |=> rx_uxp_beat_valid && $stable(
      rx_uxp_beat
  ));

  a_ctl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_tx_ctl_valid && !tx_rx_ctl_ready |=> rx_tx_ctl_valid && $stable(
      rx_tx_ctl
  ));

  // queues never refuse a push
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_push |-> side_push_ready && line_push_ready);

  a_ctl_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q2 && first_q2 && !hdr_malformed_q2 && ctl_push |-> ctl_push_ready);

  // an answer to data of a finished collective is an abort with reason PEER_ABORT from rank 0
  a_ctl_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_tx_ctl_valid |-> (rx_tx_ctl.hdr.pkt_type == PKT_ABORT) &&
      (rx_tx_ctl.hdr.reason == ST_PEER_ABORT) && (rx_tx_ctl.hdr.src_rank == '0));

  // intake rules
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      all_rx_init_done
  ) |-> !s_axis_rx_tready);

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_rx_tready);

  // A header is either counted here or forwarded, and the match pipeline counts what it is
  // forwarded. An invalid communicator's data is counted here and forwarded for its answer.
  a_header_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q2 && first_q2 && !hdr_malformed_q2 |->
      (hdr_class == RXC_NACK_ONLY && hdr_forward) ? cnt_next.valid :
      (cnt_next.valid != hdr_forward));

  // live context keys are unique
  a_one_context :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q2 && first_q2 |-> $onehot0(
      ctx_match_q2
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
