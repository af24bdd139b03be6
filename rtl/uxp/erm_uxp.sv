// Unexpected pool and matcher. The match pipeline decides every arrival, post
// and resend in one ordered stream, the pair tracker reports a pair done once
// its receive and its sends have finished, and the kill logic here drains a
// context, waits for its sends and reports it killed. Arrivals that find no
// post are refused with a retry.
module erm_uxp
  import erm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input erm_ctl_t regs_all_ctl,

    // posts from the sequencer
    input  logic          seq_uxp_post_valid,
    output logic          uxp_seq_post_ready,
    input  erm_post_t     seq_uxp_post,
    output logic          uxp_seq_pair_done_valid,
    output erm_dma_done_t uxp_seq_pair_done,
    input  logic          seq_uxp_kill_valid,
    input  ctx_id_t       seq_uxp_kill_ctx,
    output logic          uxp_seq_killed_valid,
    output ctx_id_t       uxp_seq_killed_ctx,
    output erm_abort_t    uxp_seq_abort,

    // received packets
    input  logic         rx_uxp_beat_valid,
    output logic         uxp_rx_beat_ready,
    input  erm_rx_beat_t rx_uxp_beat,

    // combine path
    output logic          uxp_cmb_beat_valid,
    input  logic          cmb_uxp_beat_ready,
    output erm_cmb_beat_t uxp_cmb_beat,
    input  logic          cmb_uxp_done_valid,
    input  erm_dma_done_t cmb_uxp_done,
    input  logic          cmb_uxp_drained_valid,
    input  ctx_id_t       cmb_uxp_drained_ctx,
    input  logic          dma_uxp_hostwr_done_valid,
    input  erm_dma_done_t dma_uxp_hostwr_done,

    // sends and retries
    output logic          uxp_tx_send_valid,
    input  logic          tx_uxp_send_ready,
    output erm_send_t     uxp_tx_send,
    input  logic          tx_uxp_send_done_valid,
    input  erm_dma_done_t tx_uxp_send_done,
    output logic          uxp_tx_ctl_valid,
    input  logic          tx_uxp_ctl_ready,
    output erm_ctl_pkt_t  uxp_tx_ctl,

    // communicator events
    input  logic     comm_all_destroy_valid,
    input  comm_id_t comm_all_destroy_comm,
    output logic     uxp_comm_user_valid,
    output logic     uxp_comm_user_inc,
    output comm_id_t uxp_comm_user_comm,
    output gen_t     uxp_comm_user_gen,

    output erm_cnt_evt_t uxp_cnt_evt,
    output logic         uxp_all_init_done
);

  localparam int unsigned FLIGHT_W = 6;

  // kill state per context
  logic [N_CTX-1:0] killing_q;
  logic [N_CTX-1:0] drain_request_q;
  logic [N_CTX-1:0] drained_q;
  logic [N_CTX-1:0] kill_hot;
  logic [N_CTX-1:0] killed_hot;
  logic [N_CTX-1:0] drain_sent_hot;
  logic [N_CTX-1:0] drained_hot;
  logic [N_CTX-1:0] mismatch_hot;
  logic [N_CTX-1:0] truncated_hot;
  logic [N_CTX-1:0] abort_hot;
  logic [N_CTX-1:0] ctx_killing;
  logic [N_CTX-1:0] killed_ready;
  logic kill_valid;
  logic [FLIGHT_W-1:0] in_flight_q[N_CTX];
  logic [N_CTX-1:0] resend_waiting;
  logic [N_CTX-1:0] abort_pending_q;
  logic [N_CTX-1:0] abort_ready;
  ctx_id_t killed_pick;
  ctx_id_t abort_pick;

  // match pipeline connections
  logic drain_sent_valid;
  ctx_id_t drain_sent_ctx;
  logic [N_CTX*N_PAIRS-1:0] pair_active;
  logic init_valid;
  ctx_id_t init_ctx;
  pair_id_t init_pair;
  logic init_recv;
  logic init_send;
  logic owe_valid;
  ctx_id_t owe_ctx;
  pair_id_t owe_pair;
  logic match_done_valid;
  erm_dma_done_t match_done;
  logic release_valid;
  ctx_id_t release_ctx;
  logic mismatch_valid;
  ctx_id_t mismatch_ctx;
  logic truncated_valid;
  ctx_id_t truncated_ctx;
  logic unused_uxp;

  // a kill for a context already being killed changes nothing
  assign kill_valid = seq_uxp_kill_valid && !killing_q[seq_uxp_kill_ctx];
  assign kill_hot = kill_valid ? (N_CTX'(1) << seq_uxp_kill_ctx) : '0;
  assign ctx_killing = killing_q | kill_hot;

  erm_uxp_match u_match (
      .clk               (clk),
      .rst_n             (rst_n),
      .retry_holdoff     (regs_all_ctl.retry_holdoff),
      .rx_valid          (rx_uxp_beat_valid),
      .rx_ready          (uxp_rx_beat_ready),
      .rx_beat           (rx_uxp_beat),
      .post_valid        (seq_uxp_post_valid),
      .post_ready        (uxp_seq_post_ready),
      .post              (seq_uxp_post),
      .ctx_killing       (ctx_killing),
      .kill_valid        (kill_valid),
      .kill_ctx          (seq_uxp_kill_ctx),
      .drain_request     (drain_request_q),
      .drain_sent_valid  (drain_sent_valid),
      .drain_sent_ctx    (drain_sent_ctx),
      .pair_active       (pair_active),
      .init_valid        (init_valid),
      .init_ctx          (init_ctx),
      .init_pair         (init_pair),
      .init_recv         (init_recv),
      .init_send         (init_send),
      .owe_valid         (owe_valid),
      .owe_ctx           (owe_ctx),
      .owe_pair          (owe_pair),
      .match_done_valid  (match_done_valid),
      .match_done        (match_done),
      .release_valid     (release_valid),
      .release_ctx       (release_ctx),
      .ctx_resend_waiting(resend_waiting),
      .mismatch_valid    (mismatch_valid),
      .mismatch_ctx      (mismatch_ctx),
      .truncated_valid   (truncated_valid),
      .truncated_ctx     (truncated_ctx),
      .cmb_valid         (uxp_cmb_beat_valid),
      .cmb_ready         (cmb_uxp_beat_ready),
      .cmb_beat          (uxp_cmb_beat),
      .send_valid        (uxp_tx_send_valid),
      .send_ready        (tx_uxp_send_ready),
      .send              (uxp_tx_send),
      .ctl_valid         (uxp_tx_ctl_valid),
      .ctl_ready         (tx_uxp_ctl_ready),
      .ctl               (uxp_tx_ctl),
      .cnt_evt           (uxp_cnt_evt)
  );

  erm_uxp_pairs u_pairs (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_valid       (init_valid),
      .init_ctx         (init_ctx),
      .init_pair        (init_pair),
      .init_recv        (init_recv),
      .init_send        (init_send),
      .owe_valid        (owe_valid),
      .owe_ctx          (owe_ctx),
      .owe_pair         (owe_pair),
      .match_done_valid (match_done_valid),
      .match_done       (match_done),
      .cmb_done_valid   (cmb_uxp_done_valid),
      .cmb_done         (cmb_uxp_done),
      .hostwr_done_valid(dma_uxp_hostwr_done_valid),
      .hostwr_done      (dma_uxp_hostwr_done),
      .sent_valid       (tx_uxp_send_done_valid),
      .sent             (tx_uxp_send_done),
      .kill_valid       (kill_valid),
      .kill_ctx         (seq_uxp_kill_ctx),
      .pair_active      (pair_active),
      .done_valid       (uxp_seq_pair_done_valid),
      .done             (uxp_seq_pair_done)
  );

  // sends between release and their last beat, per context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < N_CTX; c++) begin
        in_flight_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < N_CTX; c++) begin
        if ((release_valid && release_ctx == ctx_id_t'(c)) !=
            (tx_uxp_send_done_valid && tx_uxp_send_done.ctx == ctx_id_t'(c))) begin
          in_flight_q[c] <= (release_valid && release_ctx == ctx_id_t'(c)) ?
              in_flight_q[c] + 1'b1 : in_flight_q[c] - 1'b1;
        end
      end
    end
  end

  // kill: drain beat, drain back, sends gone, then report
  assign killed_hot = (killed_ready != '0) ? (N_CTX'(1) << killed_pick) : '0;
  assign drain_sent_hot = drain_sent_valid ? (N_CTX'(1) << drain_sent_ctx) : '0;
  assign drained_hot = cmb_uxp_drained_valid ? (N_CTX'(1) << cmb_uxp_drained_ctx) : '0;

  always_comb begin
    for (int unsigned c = 0; c < N_CTX; c++) begin
      killed_ready[c] = killing_q[c] && drained_q[c] && !drain_request_q[c] &&
          (in_flight_q[c] == '0) && !resend_waiting[c];
    end
  end

  always_comb begin
    killed_pick = '0;
    for (int i = N_CTX - 1; i >= 0; i--) begin
      if (killed_ready[i]) begin
        killed_pick = ctx_id_t'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      killing_q <= '0;
      drain_request_q <= '0;
      drained_q <= '0;
      uxp_seq_killed_valid <= 1'b0;
      uxp_seq_killed_ctx <= '0;
    end else begin
      uxp_seq_killed_valid <= (killed_ready != '0);
      uxp_seq_killed_ctx <= killed_pick;
      killing_q <= (killing_q | kill_hot) & ~killed_hot;
      drain_request_q <= (drain_request_q | kill_hot) & ~drain_sent_hot;
      drained_q <= (drained_q | drained_hot) & ~kill_hot;
    end
  end

  // mismatch aborts, one a cycle
  assign mismatch_hot = mismatch_valid ? (N_CTX'(1) << mismatch_ctx) : '0;
  assign truncated_hot = truncated_valid ? (N_CTX'(1) << truncated_ctx) : '0;
  assign abort_hot = (abort_ready != '0) ? (N_CTX'(1) << abort_pick) : '0;

  always_comb begin
    abort_ready = abort_pending_q & ~killing_q;
    abort_pick  = '0;
    for (int i = N_CTX - 1; i >= 0; i--) begin
      if (abort_ready[i]) begin
        abort_pick = ctx_id_t'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pending_q <= '0;
      uxp_seq_abort   <= '0;
    end else begin
      abort_pending_q <= (abort_pending_q | mismatch_hot | truncated_hot) & ~killing_q & ~abort_hot;
      uxp_seq_abort.valid <= (abort_ready != '0);
      uxp_seq_abort.ctx <= abort_pick;
      uxp_seq_abort.reason <= ST_MISMATCH;
    end
  end

  // no pool yet: nothing to initialise and no pool users
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uxp_all_init_done <= 1'b0;
    end else begin
      uxp_all_init_done <= 1'b1;
    end
  end

  assign uxp_comm_user_valid = 1'b0;
  assign uxp_comm_user_inc = 1'b0;
  assign uxp_comm_user_comm = '0;
  assign uxp_comm_user_gen = '0;
  assign unused_uxp = ^{comm_all_destroy_valid, comm_all_destroy_comm, regs_all_ctl};

endmodule
