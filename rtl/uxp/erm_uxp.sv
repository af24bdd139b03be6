// Unexpected pool and matcher. The match pipeline decides every arrival, post
// and resend in one ordered stream, an arrival without a post goes to the pool
// or is refused with a retry, and the pair tracker reports a pair done once its
// receive and its sends have finished. The receive of a pair that the sequencer
// posts as early counts as done when its last beat enters the ALU. The combine
// path is held by one receive at a time, RX or pool replay, and the kill logic
// here drains a context, waits for its started sends and pool entries and
// reports it killed.
module erm_uxp
  import erm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input erm_ctl_t regs_all_ctl,

    // posts from the sequencer
    input  logic            seq_uxp_post_valid,
    output logic            uxp_seq_post_ready,
    input  erm_post_t       seq_uxp_post,
    input  logic            seq_uxp_post_early,
    output logic            uxp_seq_early_room,
    input  logic            seq_uxp_snap_valid,
    input  erm_early_snap_t seq_uxp_snap,
    output logic            uxp_seq_pair_done_valid,
    output erm_dma_done_t   uxp_seq_pair_done,
    input  logic            seq_uxp_kill_valid,
    input  ctx_id_t         seq_uxp_kill_ctx,
    output logic            uxp_seq_killed_valid,
    output ctx_id_t         uxp_seq_killed_ctx,
    output erm_abort_t      uxp_seq_abort,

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
    output logic          uxp_scr_hint_valid,
    output erm_scr_addr_t uxp_scr_hint_addr,

    // sends on two release paths, and retries
    output logic                      uxp_tx_host_send_valid,
    input  logic                      tx_uxp_host_send_ready,
    output erm_send_t                 uxp_tx_host_send,
    output logic                      uxp_tx_local_send_valid,
    input  logic                      tx_uxp_local_send_ready,
    output erm_send_t                 uxp_tx_local_send,
    output send_ahead_t               uxp_tx_local_ahead,
    input  logic                      tx_uxp_host_start,
    output logic          [N_CTX-1:0] uxp_tx_ctx_queued,
    input  logic                      tx_uxp_send_done_valid,
    input  erm_dma_done_t             tx_uxp_send_done,
    output logic                      uxp_tx_ctl_valid,
    input  logic                      tx_uxp_ctl_ready,
    output erm_ctl_pkt_t              uxp_tx_ctl,

    // communicator events and live context keys
    input  logic                     comm_all_destroy_valid,
    input  comm_id_t                 comm_all_destroy_comm,
    input  logic                     comm_uxp_commit_valid,
    input  comm_id_t                 comm_uxp_commit_comm,
    input  gen_t                     comm_uxp_commit_gen,
    input  logic                     comm_uxp_retired_valid,
    input  comm_id_t                 comm_uxp_retired_comm,
    input  gen_t                     comm_uxp_retired_gen,
    input  logic                     comm_uxp_retired_gone,
    input  erm_ctx_key_t [N_CTX-1:0] seq_uxp_ctx_keys,
    output logic                     uxp_comm_user_valid,
    output logic                     uxp_comm_user_inc,
    output comm_id_t                 uxp_comm_user_comm,
    output gen_t                     uxp_comm_user_gen,

    output erm_cnt_evt_t uxp_cnt_evt,
    output logic         uxp_all_init_done,

    // free pool blocks, for FREE_COUNT
    output logic [QUOTA_W-1:0] uxp_regs_free_blocks,

    // contexts with a started send
    input logic [N_CTX-1:0] tx_uxp_ctx_busy
);

  localparam int unsigned CMB_DEPTH = 3;
  localparam int unsigned POOL_ID_W = $clog2(POOL_BLOCKS);
  localparam int unsigned POOL_COUNT_W = $clog2(POOL_BLOCKS + 1);
  localparam int unsigned ENTRY_BLOCKS_W = 5;
  localparam int unsigned STEER_MODE_W = 2;
  localparam int unsigned SPACE_W = 2;
  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned TRACK_CNT_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned TRACK_PTR_W = $clog2(TRACK_DEPTH);
  localparam int unsigned DRAIN_PATIENCE = 4;
  localparam int unsigned DRAIN_WAIT_W = $clog2(DRAIN_PATIENCE + 1);

  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_STEER,
    OWNER_REPLAY
  } cmb_owner_e;

  // kill state per context
  logic [N_CTX-1:0] killing_q;
  logic kill_in_valid_q;
  ctx_id_t kill_ctx_q;
  logic [N_CTX-1:0] kill_in_hot_q;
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
  erm_ctx_key_t rx_ctx_key;
  logic rx_ctx_present;
  logic rx_ctx_live;
  logic [N_CTX-1:0] killed_ready;
  logic kill_valid;
  logic [N_CTX-1:0] tx_busy_q;
  logic [N_CTX-1:0] kill_recent_q;
  logic [N_CTX-1:0] kill_older_q;
  logic [N_CTX-1:0] abort_pending_q;
  logic [N_CTX-1:0] abort_ready;
  ctx_id_t killed_pick;
  ctx_id_t abort_pick;

  // match pipeline connections
  logic drain_sent_valid;
  ctx_id_t drain_sent_ctx;
  ctx_id_t drain_pick;
  logic header_pop;
  logic stale_valid;
  comm_id_t stale_comm;
  logic stale_ready;
  logic steer_idle;
  logic steer_start;
  logic [STEER_MODE_W-1:0] steer_mode;
  erm_recv_t steer_recv;
  logic steer_pop;
  logic lookup_valid;
  logic lookup_post;
  logic pool_hit_m1;
  logic [POOL_ID_W-1:0] pool_hit_id_m1;
  dtype_e pool_hit_dtype_m1;
  redop_e pool_hit_op_m1;
  logic pool_hit_narrow_m1;
  pkt_bytes_t pool_hit_bytes_m1;
  logic [POOL_COUNT_W-1:0] pool_comm_blocks_m1;
  logic [POOL_COUNT_W-1:0] pool_free_blocks;
  assign uxp_regs_free_blocks = QUOTA_W'(pool_free_blocks);
  logic pool_entry_free;
  logic admit_valid;
  logic [ENTRY_BLOCKS_W-1:0] admit_blocks;
  logic admit_payload;
  logic [POOL_ID_W-1:0] admit_id;
  logic claim_valid;
  logic [POOL_ID_W-1:0] claim_id;
  logic claim_release;
  logic replay_room;
  logic replay_job_push;
  erm_recv_t replay_recv;
  erm_hdr_t admit_hdr;
  logic pool_write;
  logic pool_write_last;
  logic pool_write_broken;
  line_t pool_write_data;
  logic pool_read_valid;
  logic [POOL_ID_W-1:0] pool_read_id;
  logic [CHUNK_LINES_W-1:0] pool_read_line;
  logic pool_read_ready;
  line_t pool_read_data;
  logic pool_read_broken;
  logic replay_done_valid;
  logic [POOL_ID_W-1:0] replay_done_id;
  logic replay_skip_valid;
  logic [POOL_ID_W-1:0] replay_skip_id;
  logic [N_CTX-1:0] ctx_pool_busy;

  // combine path
  cmb_owner_e owner_q;
  logic prefer_replay_q;
  logic steer_request;
  logic steer_grant;
  logic steer_push;
  erm_cmb_beat_t steer_beat;
  logic steer_release;
  logic replay_request;
  logic replay_grant;
  logic replay_cmb_push;
  erm_cmb_beat_t replay_beat;
  logic replay_release;
  logic drain_push;
  logic drain_first;
  logic drain_first_q;
  logic [DRAIN_WAIT_W-1:0] drain_wait_q;
  logic cmb_push;
  erm_cmb_beat_t cmb_push_beat;
  logic cmb_room;
  logic [$clog2(CMB_DEPTH+1)-1:0] cmb_fill;
  logic [SPACE_W-1:0] cmb_space;
  logic steer_truncated_valid;
  ctx_id_t steer_truncated_ctx;
  logic replay_truncated_valid;
  ctx_id_t replay_truncated_ctx;
  logic [N_CTX*N_PAIRS-1:0] pair_active;
  logic init_valid;
  ctx_id_t init_ctx;
  pair_id_t init_pair;
  logic init_recv;
  logic init_send;
  logic init_early;
  logic owe_valid;
  ctx_id_t owe_ctx;
  pair_id_t owe_pair;
  logic match_done_valid;
  erm_dma_done_t match_done;
  logic pairless_valid;
  ctx_id_t pairless_ctx;
  pair_id_t pairless_pair;
  logic mismatch_valid;
  ctx_id_t mismatch_ctx;
  logic unused_uxp;

  // receives between their last beat into the combine path and their write
  logic cmb_fire;
  logic cmb_last_fire;
  logic early_valid;
  logic early_taken;
  logic track_head_early;
  ctx_id_t track_head_ctx;
  logic track_valid;
  logic [TRACK_CNT_W-1:0] track_fill;
  logic track_push_ready;
  logic [TRACK_DEPTH-1:0] track_early_q;
  ctx_id_t track_ctx_q[TRACK_DEPTH];
  logic [TRACK_PTR_W-1:0] track_write_q;
  logic [TRACK_PTR_W-1:0] track_read_q;
  logic [TRACK_DEPTH-1:0] track_leaving;
  logic [N_CTX-1:0] ctx_writing;
  logic cmb_done_pair;

  // The kill takes effect a cycle after it arrives, which keeps the port off the post decision.
  // Only stage 1 of the match pipeline sees it in its arrival cycle, so that no post of the
  // context commits once the kill is in.
  // The kill is also kept decoded, so that the context vectors take it without a decoder after
  // the flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_in_valid_q <= 1'b0;
      kill_ctx_q <= '0;
      kill_in_hot_q <= '0;
    end else begin
      kill_in_valid_q <= seq_uxp_kill_valid;
      kill_in_hot_q   <= seq_uxp_kill_valid ? (N_CTX'(1) << seq_uxp_kill_ctx) : '0;
      if (seq_uxp_kill_valid) begin
        kill_ctx_q <= seq_uxp_kill_ctx;
      end
    end
  end

  // a kill for a context already being killed changes nothing
  assign kill_hot = kill_in_hot_q & ~killing_q;
  assign kill_valid = (kill_hot != '0);
  assign ctx_killing = killing_q | kill_in_hot_q;

  // An arrival classified for a context that has since begun to abort is never admitted or
  // combined, because the kill may already have scanned the pool. One whose context has posted
  // its completion, or whose slot now holds another collective, is counted by the match pipeline
  // as the receive parser would count a packet without a live context.
  assign rx_ctx_key = seq_uxp_ctx_keys[rx_uxp_beat.hdr.ctx];
  assign rx_ctx_present = rx_ctx_key.valid && (rx_ctx_key.comm == rx_uxp_beat.hdr.hdr.comm) &&
      (rx_ctx_key.gen == rx_uxp_beat.hdr.hdr.gen) && (rx_ctx_key.seq == rx_uxp_beat.hdr.hdr.seq);
  assign rx_ctx_live = rx_ctx_present && !rx_ctx_key.aborting;

  erm_uxp_match u_match (
      .clk                (clk),
      .rst_n              (rst_n),
      .retry_holdoff      (regs_all_ctl.retry_holdoff),
      .rx_valid           (rx_uxp_beat_valid),
      .header_pop         (header_pop),
      .rx_first           (rx_uxp_beat.first),
      .rx_last            (rx_uxp_beat.last),
      .rx_hdr             (rx_uxp_beat.hdr),
      .rx_ctx_present     (rx_ctx_present),
      .rx_ctx_live        (rx_ctx_live),
      .post_valid         (seq_uxp_post_valid),
      .post_ready         (uxp_seq_post_ready),
      .post               (seq_uxp_post),
      .post_early         (seq_uxp_post_early),
      .ctx_killing        (ctx_killing),
      .kill_valid         (kill_valid),
      .kill_ctx           (kill_ctx_q),
      .kill_arrive_valid  (seq_uxp_kill_valid),
      .kill_arrive_ctx    (seq_uxp_kill_ctx),
      .ctx_keys           (seq_uxp_ctx_keys),
      .snap_valid         (seq_uxp_snap_valid),
      .snap               (seq_uxp_snap),
      .pair_active        (pair_active),
      .init_valid         (init_valid),
      .init_ctx           (init_ctx),
      .init_pair          (init_pair),
      .init_recv          (init_recv),
      .init_send          (init_send),
      .init_early         (init_early),
      .owe_valid          (owe_valid),
      .owe_ctx            (owe_ctx),
      .owe_pair           (owe_pair),
      .match_done_valid   (match_done_valid),
      .match_done         (match_done),
      .pairless_valid     (pairless_valid),
      .pairless_ctx       (pairless_ctx),
      .pairless_pair      (pairless_pair),
      .ctx_writing        (ctx_writing),
      .mismatch_valid     (mismatch_valid),
      .mismatch_ctx       (mismatch_ctx),
      .steer_idle         (steer_idle),
      .steer_start        (steer_start),
      .steer_mode         (steer_mode),
      .steer_recv         (steer_recv),
      .lookup_valid       (lookup_valid),
      .lookup_post        (lookup_post),
      .pool_hit_m1        (pool_hit_m1),
      .pool_hit_id_m1     (pool_hit_id_m1),
      .pool_hit_dtype_m1  (pool_hit_dtype_m1),
      .pool_hit_op_m1     (pool_hit_op_m1),
      .pool_hit_narrow_m1 (pool_hit_narrow_m1),
      .pool_hit_bytes_m1  (pool_hit_bytes_m1),
      .pool_comm_blocks_m1(pool_comm_blocks_m1),
      .pool_free_blocks   (pool_free_blocks),
      .pool_entry_free    (pool_entry_free),
      .admit_valid        (admit_valid),
      .admit_hdr          (admit_hdr),
      .admit_blocks       (admit_blocks),
      .admit_payload      (admit_payload),
      .claim_valid        (claim_valid),
      .claim_id           (claim_id),
      .claim_release      (claim_release),
      .replay_room        (replay_room),
      .replay_push        (replay_job_push),
      .replay_recv        (replay_recv),
      .host_send_valid    (uxp_tx_host_send_valid),
      .host_send_ready    (tx_uxp_host_send_ready),
      .host_send          (uxp_tx_host_send),
      .local_send_valid   (uxp_tx_local_send_valid),
      .local_send_ready   (tx_uxp_local_send_ready),
      .local_send         (uxp_tx_local_send),
      .local_ahead        (uxp_tx_local_ahead),
      .host_start         (tx_uxp_host_start),
      .early_room         (uxp_seq_early_room),
      .ctx_queued         (uxp_tx_ctx_queued),
      .ctl_valid          (uxp_tx_ctl_valid),
      .ctl_ready          (tx_uxp_ctl_ready),
      .ctl                (uxp_tx_ctl),
      .stale_valid        (stale_valid),
      .stale_comm         (stale_comm),
      .stale_ready        (stale_ready),
      .cnt_evt            (uxp_cnt_evt)
  );

  assign uxp_rx_beat_ready = header_pop || steer_pop;

  erm_uxp_steer u_steer (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (steer_start),
      .start_mode       (steer_mode),
      .start_recv       (steer_recv),
      .ctx_killing      (killing_q),
      .kill_valid       (kill_in_valid_q),
      .kill_ctx         (kill_ctx_q),
      .idle             (steer_idle),
      .rx_valid         (rx_uxp_beat_valid),
      .rx_first         (rx_uxp_beat.first),
      .rx_last          (rx_uxp_beat.last),
      .rx_keep          (rx_uxp_beat.keep),
      .rx_data          (rx_uxp_beat.data),
      .rx_pop           (steer_pop),
      .cmb_request      (steer_request),
      .cmb_grant        (steer_grant),
      .cmb_room         (cmb_room),
      .cmb_push         (steer_push),
      .cmb_beat         (steer_beat),
      .cmb_release      (steer_release),
      .pool_write       (pool_write),
      .pool_write_last  (pool_write_last),
      .pool_write_broken(pool_write_broken),
      .pool_write_data  (pool_write_data),
      .truncated_valid  (steer_truncated_valid),
      .truncated_ctx    (steer_truncated_ctx)
  );

  erm_uxp_pool u_pool (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_valid     (lookup_valid),
      .lookup_post      (lookup_post),
      .header_comm      (rx_uxp_beat.hdr.hdr.comm),
      .header_gen       (rx_uxp_beat.hdr.hdr.gen),
      .header_seq       (rx_uxp_beat.hdr.hdr.seq),
      .header_step      (rx_uxp_beat.hdr.hdr.step),
      .header_chunk     (rx_uxp_beat.hdr.hdr.chunk),
      .post_comm        (seq_uxp_post.send.comm),
      .post_gen         (seq_uxp_post.send.gen),
      .post_seq         (seq_uxp_post.send.seq),
      .post_step        (seq_uxp_post.recv.step),
      .post_chunk       (seq_uxp_post.recv.chunk),
      .hit_m1           (pool_hit_m1),
      .hit_id_m1        (pool_hit_id_m1),
      .hit_dtype_m1     (pool_hit_dtype_m1),
      .hit_op_m1        (pool_hit_op_m1),
      .hit_narrow_m1    (pool_hit_narrow_m1),
      .hit_bytes_m1     (pool_hit_bytes_m1),
      .comm_blocks_m1   (pool_comm_blocks_m1),
      .free_blocks      (pool_free_blocks),
      .entry_free       (pool_entry_free),
      .admit_valid      (admit_valid),
      .admit_comm       (admit_hdr.comm),
      .admit_gen        (admit_hdr.gen),
      .admit_seq        (admit_hdr.seq),
      .admit_step       (admit_hdr.step),
      .admit_chunk      (admit_hdr.chunk),
      .admit_dtype      (admit_hdr.dtype),
      .admit_op         (admit_hdr.op),
      .admit_narrow     (hdr_narrow(admit_hdr)),
      .admit_bytes      (pkt_bytes_t'(admit_hdr.payload_bytes)),
      .admit_blocks     (admit_blocks),
      .admit_payload    (admit_payload),
      .admit_id         (admit_id),
      .claim_valid      (claim_valid),
      .claim_id         (claim_id),
      .claim_release    (claim_release),
      .write_valid      (pool_write),
      .write_last       (pool_write_last),
      .write_broken     (pool_write_broken),
      .write_data       (pool_write_data),
      .read_valid       (pool_read_valid),
      .read_id          (pool_read_id),
      .read_line        (pool_read_line),
      .read_ready       (pool_read_ready),
      .read_data        (pool_read_data),
      .read_broken      (pool_read_broken),
      .replay_done_valid(replay_done_valid),
      .replay_done_id   (replay_done_id),
      .replay_skip_valid(replay_skip_valid),
      .replay_skip_id   (replay_skip_id),
      .destroy_valid    (comm_all_destroy_valid),
      .destroy_comm     (comm_all_destroy_comm),
      .kill_valid       (kill_valid),
      .kill_seen        (kill_in_valid_q),
      .kill_ctx         (kill_ctx_q),
      .ctx_keys         (seq_uxp_ctx_keys),
      .ctx_pool_busy    (ctx_pool_busy),
      .commit_valid     (comm_uxp_commit_valid),
      .commit_comm      (comm_uxp_commit_comm),
      .commit_gen       (comm_uxp_commit_gen),
      .retired_valid    (comm_uxp_retired_valid),
      .retired_comm     (comm_uxp_retired_comm),
      .retired_gen      (comm_uxp_retired_gen),
      .retired_gone     (comm_uxp_retired_gone),
      .stale_valid      (stale_valid),
      .stale_comm       (stale_comm),
      .stale_ready      (stale_ready),
      .comm_user_valid  (uxp_comm_user_valid),
      .comm_user_inc    (uxp_comm_user_inc),
      .comm_user_comm   (uxp_comm_user_comm),
      .comm_user_gen    (uxp_comm_user_gen),
      .init_done        (uxp_all_init_done)
  );

  erm_uxp_replay u_replay (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_push            (replay_job_push),
      .job_id              (claim_id),
      .job_recv            (replay_recv),
      .job_room            (replay_room),
      .ctx_killing         (ctx_killing),
      .read_valid          (pool_read_valid),
      .read_id             (pool_read_id),
      .read_line           (pool_read_line),
      .read_ready          (pool_read_ready),
      .read_data           (pool_read_data),
      .read_broken         (pool_read_broken),
      .done_valid          (replay_done_valid),
      .done_id             (replay_done_id),
      .skip_valid          (replay_skip_valid),
      .skip_id             (replay_skip_id),
      .cmb_request         (replay_request),
      .cmb_grant           (replay_grant),
      .cmb_space           (cmb_space),
      .cmb_push            (replay_cmb_push),
      .cmb_beat            (replay_beat),
      .cmb_release         (replay_release),
      .truncated_valid     (replay_truncated_valid),
      .truncated_ctx       (replay_truncated_ctx),
      .operand_hint_valid_q(uxp_scr_hint_valid),
      .operand_hint_addr_q (uxp_scr_hint_addr)
  );

  // combine path: one receive at a time, RX and replay taking turns
  assign steer_grant = (owner_q == OWNER_STEER) || (owner_q == OWNER_NONE && steer_request &&
      !(replay_request && prefer_replay_q) && !drain_first_q);
  assign replay_grant = (owner_q == OWNER_REPLAY) ||
      (owner_q == OWNER_NONE && replay_request && !steer_grant && !drain_first_q);
  assign drain_first = drain_first_q || (!steer_request && !replay_request);
  assign drain_push = (owner_q == OWNER_NONE) && drain_first && cmb_room && (drain_request_q != '0);

  // A drain beat takes a free path at once. After DRAIN_PATIENCE refused cycles the drains go
  // ahead of every new receive until none is left, so a busy path holds a kill for at most the
  // rest of the receive it carries.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_wait_q  <= '0;
      drain_first_q <= 1'b0;
    end else if ((drain_request_q & ~drain_sent_hot) == '0) begin
      drain_wait_q  <= '0;
      drain_first_q <= 1'b0;
    end else if (!drain_push && !drain_first_q) begin
      drain_wait_q  <= drain_wait_q + 1'b1;
      drain_first_q <= drain_wait_q == DRAIN_WAIT_W'(DRAIN_PATIENCE - 1);
    end
  end

  always_comb begin
    drain_pick = '0;
    for (int i = N_CTX - 1; i >= 0; i--) begin
      if (drain_request_q[i]) begin
        drain_pick = ctx_id_t'(i);
      end
    end
  end

  assign drain_sent_valid = drain_push;
  assign drain_sent_ctx   = drain_pick;

  always_comb begin
    cmb_push = 1'b0;
    cmb_push_beat = '0;
    if (steer_grant && steer_push) begin
      cmb_push = 1'b1;
      cmb_push_beat = steer_beat;
    end else if (replay_grant && replay_cmb_push) begin
      cmb_push = 1'b1;
      cmb_push_beat = replay_beat;
    end else if (drain_push) begin
      cmb_push = 1'b1;
      cmb_push_beat.recv.ctx = drain_pick;
      cmb_push_beat.drain = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= OWNER_NONE;
      prefer_replay_q <= 1'b0;
    end else begin
      case (owner_q)
        OWNER_NONE: begin
          if (steer_grant && steer_push && !steer_release) begin
            owner_q <= OWNER_STEER;
            prefer_replay_q <= 1'b1;
          end else if (replay_grant && replay_cmb_push && !replay_release) begin
            owner_q <= OWNER_REPLAY;
            prefer_replay_q <= 1'b0;
          end
        end
        OWNER_STEER: begin
          if (steer_release || !steer_request) begin
            owner_q <= OWNER_NONE;
          end
        end
        default: begin
          if (replay_release || !replay_request) begin
            owner_q <= OWNER_NONE;
          end
        end
      endcase
    end
  end

  erm_fifo #(
      .data_t(erm_cmb_beat_t),
      .DEPTH (CMB_DEPTH)
  ) u_cmb_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmb_push),
      .push_ready(cmb_room),
      .push_data (cmb_push_beat),
      .pop_valid (uxp_cmb_beat_valid),
      .pop_ready (cmb_uxp_beat_ready),
      .pop_data  (uxp_cmb_beat),
      .fill_count(cmb_fill)
  );

  assign cmb_space = SPACE_W'(CMB_DEPTH) - SPACE_W'(cmb_fill);

  erm_uxp_pairs u_pairs (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_valid       (init_valid),
      .init_ctx         (init_ctx),
      .init_pair        (init_pair),
      .init_recv        (init_recv),
      .init_send        (init_send),
      .init_early       (init_early),
      .owe_valid        (owe_valid),
      .owe_ctx          (owe_ctx),
      .owe_pair         (owe_pair),
      .early_valid      (early_valid),
      .early_ctx        (uxp_cmb_beat.recv.ctx),
      .early_pair       (uxp_cmb_beat.recv.pair),
      .early_taken      (early_taken),
      .match_done_valid (match_done_valid),
      .match_done       (match_done),
      .cmb_done_valid   (cmb_done_pair),
      .cmb_done         (cmb_uxp_done),
      .hostwr_done_valid(dma_uxp_hostwr_done_valid),
      .hostwr_done      (dma_uxp_hostwr_done),
      .sent_valid       (tx_uxp_send_done_valid),
      .sent             (tx_uxp_send_done),
      .pairless_valid   (pairless_valid),
      .pairless_ctx     (pairless_ctx),
      .pairless_pair    (pairless_pair),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx_q),
      .pair_active      (pair_active),
      .done_valid       (uxp_seq_pair_done_valid),
      .done             (uxp_seq_pair_done)
  );

  // A pair whose receive was reported done when its last beat entered the ALU must not see the
  // done of that write, because its slot may already hold the next pair. Results leave the
  // combine path in the order their last beats went in, so a small queue matches them up.
  assign cmb_fire = uxp_cmb_beat_valid && cmb_uxp_beat_ready;
  assign cmb_last_fire = cmb_fire && !uxp_cmb_beat.announce && !uxp_cmb_beat.drain &&
      uxp_cmb_beat.last &&
      ((uxp_cmb_beat.recv.kind == RCV_COMBINE) || (uxp_cmb_beat.recv.kind == RCV_STORE));
  assign early_valid = cmb_last_fire && (uxp_cmb_beat.recv.kind == RCV_COMBINE);
  assign track_valid = (track_fill != '0);
  assign track_push_ready = (32'(track_fill) < TRACK_DEPTH);
  assign track_head_early = track_early_q[track_read_q];
  assign track_head_ctx = track_ctx_q[track_read_q];
  assign cmb_done_pair = cmb_uxp_done_valid && !(track_valid && track_head_early);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_write_q <= '0;
      track_read_q  <= '0;
      track_fill    <= '0;
      track_early_q <= '0;
    end else begin
      if (cmb_last_fire) begin
        track_write_q <= track_write_q + 1'b1;
        track_early_q[track_write_q] <= early_taken;
      end
      if (cmb_uxp_done_valid && track_valid) begin
        track_read_q <= track_read_q + 1'b1;
        if (!(cmb_last_fire && track_write_q == track_read_q)) begin
          track_early_q[track_read_q] <= 1'b0;
        end
      end
      track_fill <= track_fill + TRACK_CNT_W'(cmb_last_fire) -
          TRACK_CNT_W'(cmb_uxp_done_valid && track_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (cmb_last_fire) begin
      track_ctx_q[track_write_q] <= uxp_cmb_beat.recv.ctx;
    end
  end

  // Scratch sends of a context wait while one of its early results is still on its way. The
  // packet builder reads a send's payload at the earliest one cycle after taking it, so the send
  // may go in the cycle of the write.
  assign track_leaving = (cmb_uxp_done_valid && track_valid) ?
      (TRACK_DEPTH'(1) << track_read_q) : '0;

  always_comb begin
    ctx_writing = '0;
    for (int unsigned i = 0; i < TRACK_DEPTH; i++) begin
      if (track_early_q[i] && !track_leaving[i]) begin
        ctx_writing[track_ctx_q[i]] = 1'b1;
      end
    end
  end

  // Started sends are sampled from a flop, and a kill is not reported within three cycles of
  // its arrival. A send that the packet builder starts in the cycle of the kill or the next one
  // shows in its busy bit a cycle later and here one more cycle on, so the kill always sees it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_busy_q <= '0;
      kill_recent_q <= '0;
      kill_older_q <= '0;
    end else begin
      tx_busy_q <= tx_uxp_ctx_busy;
      kill_recent_q <= kill_hot;
      kill_older_q <= kill_recent_q;
    end
  end

  // kill: drain beat, drain back, started sends gone, then report
  assign killed_hot = (killed_ready != '0) ? (N_CTX'(1) << killed_pick) : '0;
  assign drain_sent_hot = drain_sent_valid ? (N_CTX'(1) << drain_sent_ctx) : '0;
  assign drained_hot = cmb_uxp_drained_valid ? (N_CTX'(1) << cmb_uxp_drained_ctx) : '0;

  always_comb begin
    for (int unsigned c = 0; c < N_CTX; c++) begin
      killed_ready[c] = killing_q[c] && drained_q[c] && !drain_request_q[c] && !tx_busy_q[c] &&
          !kill_recent_q[c] && !kill_older_q[c] && !ctx_pool_busy[c];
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
  assign truncated_hot = (steer_truncated_valid ? (N_CTX'(1) << steer_truncated_ctx) : '0) |
      (replay_truncated_valid ? (N_CTX'(1) << replay_truncated_ctx) : '0);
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

  // The pool picks its own free entry, and admission takes only the key and size of a header.
  assign unused_uxp = ^{
    regs_all_ctl.quiesce,
    regs_all_ctl.watchdog_limit,
    regs_all_ctl.drain_quiet,
    admit_id,
    admit_hdr,
    track_push_ready,
    track_head_ctx,
    rx_ctx_key.inc
  };

endmodule
