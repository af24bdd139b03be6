// Matcher assertions
module erm_uxp_chk
  import erm_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      uxp_cmb_beat_valid,
    input logic                      cmb_uxp_beat_ready,
    input erm_cmb_beat_t             uxp_cmb_beat,
    input logic                      uxp_tx_host_send_valid,
    input logic                      tx_uxp_host_send_ready,
    input erm_send_t                 uxp_tx_host_send,
    input logic                      uxp_tx_local_send_valid,
    input logic                      tx_uxp_local_send_ready,
    input erm_send_t                 uxp_tx_local_send,
    input logic                      uxp_seq_early_room,
    input logic                      uxp_seq_post_ready,
    input logic                      seq_uxp_post_valid,
    input erm_post_t                 seq_uxp_post,
    input logic                      uxp_tx_ctl_valid,
    input logic                      tx_uxp_ctl_ready,
    input erm_ctl_pkt_t              uxp_tx_ctl,
    input logic                      uxp_seq_killed_valid,
    input ctx_id_t                   uxp_seq_killed_ctx,
    // only the valid and abort flags of a key are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_ctx_key_t  [N_CTX-1:0] seq_uxp_ctx_keys,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [N_CTX-1:0] killing_q,
    input logic                      cmb_push,
    input logic                      cmb_room,
    input logic                      steer_grant,
    input logic                      steer_push,
    input logic                      replay_grant,
    input logic                      replay_cmb_push,
    input logic                      cmb_last_fire,
    input logic                      track_valid,
    input logic                      track_push_ready,
    input ctx_id_t                   track_head_ctx,
    input logic                      cmb_uxp_done_valid,
    input erm_dma_done_t             cmb_uxp_done
);

  logic [N_CTX-1:0] killing_prev_q;
  logic [N_CTX-1:0] live_prev_q;
  logic [N_CTX-1:0] completed_owing;

  always_ff @(posedge clk) begin
    killing_prev_q <= killing_q;
    for (int c = 0; c < N_CTX; c++) begin
      live_prev_q[c] <= seq_uxp_ctx_keys[c].valid && !seq_uxp_ctx_keys[c].aborting;
    end
  end

  // A context completes when its key goes away without an abort.
  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      completed_owing[c] = live_prev_q[c] && !seq_uxp_ctx_keys[c].valid &&
          (u_pairs.pairless_q[c*N_PAIRS+:N_PAIRS] != '0);
    end
  end

  // Assertions sample the reset synchronously, which lint would read as a mixed reset net.
  /* verilator lint_off SYNCASYNCNET */

  // handshakes
  a_cmb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    uxp_cmb_beat_valid && !cmb_uxp_beat_ready |=> uxp_cmb_beat_valid && $stable(
      uxp_cmb_beat
  ));

  a_host_send_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    uxp_tx_host_send_valid && !tx_uxp_host_send_ready |=> uxp_tx_host_send_valid && $stable(
      uxp_tx_host_send
  ));

  a_local_send_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    uxp_tx_local_send_valid && !tx_uxp_local_send_ready |=> uxp_tx_local_send_valid && $stable(
      uxp_tx_local_send
  ));

  // each path carries only its own sends
  a_host_path_sends :
  assert property (@(posedge clk) disable iff (!rst_n)
    uxp_tx_host_send_valid |-> uxp_tx_host_send.src == SRC_HOST && uxp_tx_host_send.bytes != '0);

  a_local_path_sends :
  assert property (@(posedge clk) disable iff (!rst_n)
    uxp_tx_local_send_valid |-> !(uxp_tx_local_send.src == SRC_HOST &&
        uxp_tx_local_send.bytes != '0));

  a_ctl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    uxp_tx_ctl_valid && !tx_uxp_ctl_ready |=> uxp_tx_ctl_valid && $stable(
      uxp_tx_ctl
  ));

  // queues never refuse a push
  a_cmb_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmb_push |-> cmb_room);

  a_cmb_one_pusher :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(steer_grant && steer_push && replay_grant && replay_cmb_push));

  a_send_room :
  assert property (@(posedge clk) disable iff (!rst_n) u_match.send_push_m1 |-> (u_match.host_path(
      u_match.send_push_beat_m1.src, u_match.send_push_beat_m1.bytes
  ) ? (u_match.u_release.host_fill != ($bits(
      u_match.u_release.host_fill
  ))'(u_match.HOST_SEND_DEPTH)) : (u_match.u_release.local_fill != ($bits(
      u_match.u_release.local_fill
  ))'(u_match.LOCAL_SEND_DEPTH))));

  // A post without a host payload waits for host room at most one cycle, then only for local
  // room.
  a_local_never_waits_for_host :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_uxp_post_valid && !u_match.post_dead_q && u_match.replay_room &&
        !(seq_uxp_post.send.valid && u_match.host_path(
      seq_uxp_post.send.src, seq_uxp_post.send.bytes
  )) && u_match.local_room_m0 && $past(
      seq_uxp_post_valid && !uxp_seq_post_ready
  ) |-> u_match.post_ok);

  // The early room leaves a place for every early post that may be on its way.
  a_early_room_honest :
  assert property (@(posedge clk) disable iff (!rst_n)
    uxp_seq_early_room |-> int'(u_match.HOST_SEND_DEPTH) - int'(u_match.u_release.host_fill) -
        int'(u_match.host_maybe_m1) - int'(u_match.holdoff_host_fill) >=
        int'(EARLY_POSTS_IN_FLIGHT));

  a_ctl_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_match.answer_m1 |-> u_match.ctl_push_ready);

  a_holdoff_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_match.holdoff_push_m1 |-> (u_match.holdoff_host_m1 ? u_match.holdoff_host_room :
        u_match.holdoff_local_room));

  // owed sends stay within two bits and never go below zero
  a_owed_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (u_pairs.up & u_pairs.owed_low_q & u_pairs.owed_high_q) == '0);

  a_owed_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (u_pairs.down & u_pairs.active_q & ~u_pairs.owed_low_q & ~u_pairs.owed_high_q) == '0);

  // Resends of early sends are answered before the partner sends the data that completes us, so
  // none is left when a live context completes.
  a_no_pairless_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n) completed_owing == '0);

  // one resend of an early send at a time per slot
  a_pairless_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_pairs.pairless_valid |-> !u_pairs.pairless_q[{
    u_pairs.pairless_ctx, u_pairs.pairless_pair
  }]);

  // killed only for a context being killed
  a_killed_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
    uxp_seq_killed_valid |-> killing_prev_q[uxp_seq_killed_ctx]);

  // every combine done belongs to a receive whose last beat was taken, in order
  a_track_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmb_last_fire |-> track_push_ready);

  a_track_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmb_uxp_done_valid |-> track_valid && (cmb_uxp_done.ctx == track_head_ctx));

  // pool blocks and entries have one owner
  a_block_free_on_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_pool.write_valid && (u_pool.fill_line_q[2:0] == '0) |->
        u_pool.block_free_q[u_pool.alloc_block]);

  a_pool_blocks_bound :
  assert property (@(posedge clk) disable iff (!rst_n) u_pool.free_avail_q <= 7'(POOL_BLOCKS));

  a_admit_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_pool.admit_valid |-> !u_pool.valid_q[u_pool.admit_id]);

  a_write_while_filling :
  assert property (@(posedge clk) disable iff (!rst_n) u_pool.write_valid |-> u_pool.fill_active_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule
