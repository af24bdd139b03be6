// Assertions of the sequencer's issue pipeline
module erm_seq_issue_chk
  import erm_pkg::*;
  import erm_seq_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic      [$clog2(EARLY_POSTS_IN_FLIGHT+1)-1:0] early_count_q,
    input logic                                            early_ready,
    input logic                                            uxp_seq_early_room,
    input logic                                            seq_uxp_post_valid,
    input erm_post_t                                       seq_uxp_post
);

  // early posts between the pick and the match pipeline's port
  a_early_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) early_count_q <= ($bits(
      early_count_q
  ))'(EARLY_POSTS_IN_FLIGHT));
  a_early_room :
  assert property (@(posedge clk) disable iff (!rst_n) early_ready |-> uxp_seq_early_room);

  // an early send posts alone, from host, at halving step 0
  a_early_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_uxp_post_valid && seq_uxp_post.send.valid && seq_uxp_post.send.early |->
      !seq_uxp_post.recv.valid && (seq_uxp_post.send.src == SRC_HOST) &&
      (seq_uxp_post.send.step == STEP_DOUBLING_BASE));

endmodule
