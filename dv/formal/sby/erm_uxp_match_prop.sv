// Proof harness for the match pipeline: an arrival and a post of one key never both miss, dead
// posts, counter events of arrivals whose context aborts or ends before the match
module erm_uxp_match_prop
  import erm_pkg::*;
#(
    localparam int unsigned POOL_ID_W = $clog2(POOL_BLOCKS),
    localparam int unsigned POOL_COUNT_W = $clog2(POOL_BLOCKS + 1),
    localparam int unsigned ENTRY_BLOCKS_W = 5,
    localparam int unsigned STEER_MODE_W = 2
) (
    input logic clk,
    input logic rst_n,
    input erm_rx_hdr_t rx_hdr_in,
    input erm_post_t post_in,
    input logic pool_hit_other,
    input ctx_id_t watch_ctx,
    input comm_id_t watch_comm,
    input gen_t watch_gen,
    input seq_t watch_seq,
    input step_t watch_step,
    input chunk_t watch_chunk,
    input logic [15:0] retry_holdoff,
    input logic rx_valid,
    input logic rx_last,
    input logic rx_ctx_present_in,
    input logic rx_ctx_live_in,
    input logic kill_in,
    input ctx_id_t kill_ctx_in,
    input logic [N_CTX-1:0] kill_done_in,
    input logic post_valid,
    input logic post_early,
    input logic [N_CTX*N_PAIRS-1:0] pair_active,
    input logic [N_CTX-1:0] ctx_writing,
    input erm_ctx_key_t [N_CTX-1:0] ctx_keys,
    input logic steer_idle,
    input logic [POOL_ID_W-1:0] pool_hit_id_m1,
    input dtype_e pool_hit_dtype_m1,
    input redop_e pool_hit_op_m1,
    input pkt_bytes_t pool_hit_bytes_m1,
    input logic [POOL_COUNT_W-1:0] pool_comm_blocks_m1,
    input logic [POOL_COUNT_W-1:0] pool_free_blocks,
    input logic pool_entry_free,
    input logic replay_room,
    input logic host_send_ready,
    input logic local_send_ready,
    input logic host_start,
    input logic snap_valid,
    input erm_early_snap_t snap,
    input logic ctl_ready,
    input logic stale_valid,
    input comm_id_t stale_comm
);

  // only the decisions on the watched key are checked here
  // verilator lint_off UNUSEDSIGNAL
  logic header_pop;
  logic post_ready;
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
  logic steer_start;
  logic [STEER_MODE_W-1:0] steer_mode;
  erm_recv_t steer_recv;
  logic lookup_valid;
  logic lookup_post;
  comm_id_t lookup_comm;
  gen_t lookup_gen;
  seq_t lookup_seq;
  step_t lookup_step;
  chunk_t lookup_chunk;
  logic admit_valid;
  erm_hdr_t admit_hdr;
  logic [ENTRY_BLOCKS_W-1:0] admit_blocks;
  logic admit_payload;
  logic claim_valid;
  logic [POOL_ID_W-1:0] claim_id;
  logic claim_release;
  logic replay_push;
  erm_recv_t replay_recv;
  logic host_send_valid;
  erm_send_t host_send;
  logic local_send_valid;
  erm_send_t local_send;
  send_ahead_t local_ahead;
  logic early_room;
  logic [N_CTX-1:0] ctx_queued;
  logic ctl_valid;
  erm_ctl_pkt_t ctl;
  logic stale_ready;
  erm_cnt_evt_t cnt_evt;
  // verilator lint_on UNUSEDSIGNAL

  erm_rx_hdr_t rx_hdr;
  erm_post_t post;
  logic pool_hit_m1;
  logic [N_CTX-1:0] ctx_killing;
  logic kill_valid;
  logic kill_arrive_valid;
  logic kill_q;
  ctx_id_t kill_ctx_q;

  erm_uxp_match u_match (
      .clk(clk),
      .rst_n(rst_n),
      .retry_holdoff(retry_holdoff),
      .rx_valid(rx_valid),
      .header_pop(header_pop),
      .rx_first(1'b1),
      .rx_last(rx_last),
      .rx_hdr(rx_hdr),
      .rx_ctx_present(rx_ctx_present_in),
      .rx_ctx_live(rx_ctx_live_in),
      .post_valid(post_valid),
      .post_ready(post_ready),
      .post(post),
      .post_early(post_early),
      .ctx_killing(ctx_killing),
      .kill_valid(kill_valid),
      .kill_ctx(kill_ctx_q),
      .kill_arrive_valid(kill_arrive_valid),
      .kill_arrive_ctx(kill_ctx_in),
      .ctx_keys(ctx_keys),
      .snap_valid(snap_valid),
      .snap(snap),
      .pair_active(pair_active),
      .init_valid(init_valid),
      .init_ctx(init_ctx),
      .init_pair(init_pair),
      .init_recv(init_recv),
      .init_send(init_send),
      .init_early(init_early),
      .owe_valid(owe_valid),
      .owe_ctx(owe_ctx),
      .owe_pair(owe_pair),
      .match_done_valid(match_done_valid),
      .match_done(match_done),
      .pairless_valid(pairless_valid),
      .pairless_ctx(pairless_ctx),
      .pairless_pair(pairless_pair),
      .ctx_writing(ctx_writing),
      .mismatch_valid(mismatch_valid),
      .mismatch_ctx(mismatch_ctx),
      .steer_idle(steer_idle),
      .steer_start(steer_start),
      .steer_mode(steer_mode),
      .steer_recv(steer_recv),
      .lookup_valid(lookup_valid),
      .lookup_post(lookup_post),
      .pool_hit_m1(pool_hit_m1),
      .pool_hit_id_m1(pool_hit_id_m1),
      .pool_hit_dtype_m1(pool_hit_dtype_m1),
      .pool_hit_op_m1(pool_hit_op_m1),
      .pool_hit_bytes_m1(pool_hit_bytes_m1),
      .pool_comm_blocks_m1(pool_comm_blocks_m1),
      .pool_free_blocks(pool_free_blocks),
      .pool_entry_free(pool_entry_free),
      .admit_valid(admit_valid),
      .admit_hdr(admit_hdr),
      .admit_blocks(admit_blocks),
      .admit_payload(admit_payload),
      .claim_valid(claim_valid),
      .claim_id(claim_id),
      .claim_release(claim_release),
      .replay_room(replay_room),
      .replay_push(replay_push),
      .replay_recv(replay_recv),
      .host_send_valid(host_send_valid),
      .host_send_ready(host_send_ready),
      .host_send(host_send),
      .local_send_valid(local_send_valid),
      .local_send_ready(local_send_ready),
      .local_send(local_send),
      .local_ahead(local_ahead),
      .host_start(host_start),
      .early_room(early_room),
      .ctx_queued(ctx_queued),
      .ctl_valid(ctl_valid),
      .ctl_ready(ctl_ready),
      .ctl(ctl),
      .stale_valid(stale_valid),
      .stale_comm(stale_comm),
      .stale_ready(stale_ready),
      .cnt_evt(cnt_evt)
  );

  // The proof starts from these flags' initial values, and disable iff samples
  // the asynchronous reset of the design.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // The watched key is picked by free values in the first cycle.
  ctx_id_t  watch_ctx_q;
  comm_id_t watch_comm_q;
  gen_t     watch_gen_q;
  seq_t     watch_seq_q;
  step_t    watch_step_q;
  chunk_t   watch_chunk_q;

  always_ff @(posedge clk) begin
    if (first_q) begin
      watch_ctx_q   <= watch_ctx;
      watch_comm_q  <= watch_comm;
      watch_gen_q   <= watch_gen;
      watch_seq_q   <= watch_seq;
      watch_step_q  <= watch_step;
      watch_chunk_q <= watch_chunk;
    end
  end

  function automatic logic hdr_watched(erm_hdr_t hdr);
    return hdr.comm == watch_comm_q && hdr.gen == watch_gen_q && hdr.seq == watch_seq_q &&
        hdr.step == watch_step_q && hdr.chunk == watch_chunk_q;
  endfunction

  function automatic logic post_watched(erm_post_t p);
    return p.recv.valid && p.send.comm == watch_comm_q && p.send.gen == watch_gen_q &&
        p.send.seq == watch_seq_q && p.recv.step == watch_step_q && p.recv.chunk == watch_chunk_q;
  endfunction

  assign rx_hdr = rx_hdr_in;
  assign post = post_in;

  // the key that the pool compares
  assign lookup_comm = lookup_post ? post.send.comm : rx_hdr.hdr.comm;
  assign lookup_gen = lookup_post ? post.send.gen : rx_hdr.hdr.gen;
  assign lookup_seq = lookup_post ? post.send.seq : rx_hdr.hdr.seq;
  assign lookup_step = lookup_post ? post.recv.step : rx_hdr.hdr.step;
  assign lookup_chunk = lookup_post ? post.recv.chunk : rx_hdr.hdr.chunk;

  logic post_fire;
  logic post_fire_watched;
  logic lookup_watched;
  logic admit_watched;
  logic post_watched_m1;
  logic arrive_watched_m1;
  assign post_fire = post_valid && post_ready;
  assign post_fire_watched = post_fire && post_watched(post);
  assign lookup_watched    = lookup_valid && lookup_comm == watch_comm_q && lookup_gen == watch_gen_q &&
      lookup_seq == watch_seq_q && lookup_step == watch_step_q && lookup_chunk == watch_chunk_q;
  assign admit_watched = admit_valid && hdr_watched(admit_hdr);
  assign post_watched_m1 = (u_match.op_m1 == 2'd2) && post_watched(u_match.post_m1);
  assign arrive_watched_m1 = (u_match.op_m1 == 2'd1) && hdr_watched(u_match.rx_hdr_m1.hdr);

  // Kills. Without KILLS none comes. With it the harness keeps the kill state of erm_uxp: a kill
  // comes only for an aborting context, which stays aborting with its tag from then on, it takes
  // effect through a register a cycle after it arrives, and it is reported at any later cycle.
  logic [N_CTX-1:0] killing_q;
  logic [N_CTX-1:0] seen_once_q;
  logic [N_CTX-1:0] killed_once_q;
  inc_t             killed_inc_q  [N_CTX];
  logic [N_CTX-1:0] kill_hot;
  logic [N_CTX-1:0] arrive_hot;

`ifdef KILLS
  assign kill_arrive_valid = kill_in;
  assign kill_valid = kill_q && !killing_q[kill_ctx_q];
  assign ctx_killing = killing_q | (kill_q ? (N_CTX'(1) << kill_ctx_q) : '0);

  always_comb begin
    if (rst_n) begin
      if (kill_in) assume (ctx_keys[kill_ctx_in].aborting);
      for (int c = 0; c < N_CTX; c++) begin
        if (seen_once_q[c]) assume (ctx_keys[c].aborting && ctx_keys[c].inc == killed_inc_q[c]);
      end
    end
  end
`else
  assign kill_arrive_valid = 1'b0;
  assign kill_valid = 1'b0;
  assign ctx_killing = '0;
`endif

  assign kill_hot   = kill_valid ? (N_CTX'(1) << kill_ctx_q) : '0;
  assign arrive_hot = kill_arrive_valid ? (N_CTX'(1) << kill_ctx_in) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q        <= 1'b0;
      kill_ctx_q    <= '0;
      killing_q     <= '0;
      seen_once_q   <= '0;
      killed_once_q <= '0;
    end else begin
      kill_q        <= kill_arrive_valid;
      kill_ctx_q    <= kill_ctx_in;
      killing_q     <= (killing_q | kill_hot) & ~(kill_done_in & ~kill_hot);
      seen_once_q   <= seen_once_q | arrive_hot;
      killed_once_q <= killed_once_q | kill_hot;
    end
  end

  always_ff @(posedge clk) begin
    if (kill_arrive_valid && !seen_once_q[kill_ctx_in]) begin
      killed_inc_q[kill_ctx_in] <= ctx_keys[kill_ctx_in].inc;
    end
  end

  // shadow of the watched key
  logic posted_q;
  logic in_pool_q;
  logic lookup_watched_q;
  logic hit_watched_q;
  logic post_waiting_q;
  logic rx_wait_q;
  logic post_wait_q;
  erm_rx_hdr_t rx_held_q;
  erm_post_t post_held_q;

  // The pool is a shadow for the watched key and free for every other key.
  // An admission is seen by a lookup in its own cycle, as in the pool.
  assign pool_hit_m1 = lookup_watched_q ? hit_watched_q : pool_hit_other;

  // Receive parser and sequencer contract. A header and a post hold until
  // taken. An arrival of the watched key belongs to its context, and is
  // classified unexpected only before that context posts. The watched slot
  // takes one post, the watched one, and only once.
  always_comb begin
    if (rst_n) begin
      if (rx_wait_q) assume (rx_valid && rx_hdr == rx_held_q);
      if (post_wait_q) assume (post_valid && post == post_held_q);
      // A live context is present. The context of an arrival of the watched key is live, and
      // other arrivals may find theirs aborting or gone.
      if (rx_ctx_live_in) assume (rx_ctx_present_in);
      if (rx_valid && hdr_watched(rx_hdr.hdr)) begin
        assume (rx_hdr.ctx_hit && rx_hdr.ctx == watch_ctx_q && rx_ctx_live_in);
        assume (rx_hdr.rx_class == RXC_CTX_DATA ||
                (rx_hdr.rx_class == RXC_UNEXPECTED && !posted_q && !post_fire_watched));
      end
      if (post_valid && post.recv.valid && post.recv.ctx == watch_ctx_q &&
          post.recv.chunk[PAIR_W-1:0] == watch_chunk_q[PAIR_W-1:0]) begin
        assume (post_watched(post) && !posted_q);
      end
      if (post_valid && post_watched(post)) assume (post.recv.ctx == watch_ctx_q);
      // Both halves of a post name one context and tag. The watched post is live, and the keys
      // are free for every other post.
      if (post_valid && post.recv.valid) begin
        assume (post.recv.ctx == post.send.ctx && post.recv.inc == post.send.inc);
      end
      if (post_valid && post_watched(post)) begin
        assume (!ctx_work_dead(ctx_keys[post.send.ctx], post.send.inc));
      end
      // A slot is admitted again only once its collective has ended, so the watched context is
      // not admitted after its post.
      if (snap_valid && snap.ctx == watch_ctx_q) assume (!posted_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_q         <= 1'b0;
      in_pool_q        <= 1'b0;
      lookup_watched_q <= 1'b0;
      hit_watched_q    <= 1'b0;
      post_waiting_q   <= 1'b0;
      rx_wait_q        <= 1'b0;
      post_wait_q      <= 1'b0;
    end else begin
      rx_wait_q        <= rx_valid && !header_pop;
      post_wait_q      <= post_valid && !post_ready;
      lookup_watched_q <= lookup_watched;
      hit_watched_q    <= in_pool_q || admit_watched;
      if (post_fire_watched) begin
        posted_q <= 1'b1;
      end
      if (admit_watched) begin
        in_pool_q <= 1'b1;
      end
      if (claim_valid && post_watched_m1) begin
        in_pool_q <= 1'b0;
      end
      if (post_watched_m1 && !claim_valid) begin
        post_waiting_q <= 1'b1;
      end
      if (arrive_watched_m1 && u_match.accept_m1) begin
        post_waiting_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    rx_held_q   <= rx_hdr;
    post_held_q <= post;
  end

`ifndef KILLS
  // an arrival and a post of the watched key never both miss
  a_not_both_missed :
  assert property (@(posedge clk) disable iff (!rst_n) !(post_waiting_q && in_pool_q));

  a_arrival_sees_post :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(arrive_watched_m1 && post_waiting_q) || u_match.slot_hit_m1);

  a_post_sees_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) !(post_watched_m1 && in_pool_q) || claim_valid);

  // Induction invariants. The watched post writes the watched slot of the
  // posted-receive table once, sets its valid bit a cycle later, and waits
  // only while both are in place. The pool shadow answers a watched lookup
  // with every entry admitted before it.
  typedef struct packed {
    comm_id_t  comm;
    gen_t      gen;
    seq_t      seq;
    erm_recv_t recv;
  } slot_entry_t;

  logic        [CTX_W+PAIR_W-1:0] watch_slot;
  slot_entry_t                    watch_entry;
  logic                           entry_watched;
  logic                           slot_valid;

  assign watch_slot = {watch_ctx_q, watch_chunk_q[PAIR_W-1:0]};
  assign watch_entry = slot_entry_t'(u_match.u_recv_table.g_flops.mem_q[watch_slot]);
  assign entry_watched = watch_entry.recv.valid && watch_entry.comm == watch_comm_q &&
      watch_entry.gen == watch_gen_q && watch_entry.seq == watch_seq_q &&
      watch_entry.recv.step == watch_step_q && watch_entry.recv.chunk == watch_chunk_q;
  assign slot_valid = u_match.recv_valid_q[watch_slot];

  a_inv_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !posted_q || (entry_watched && (slot_valid != post_watched_m1)));

  a_inv_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!slot_valid || posted_q) && (!post_watched_m1 || (posted_q && lookup_watched_q)));

  a_inv_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) !post_waiting_q || slot_valid);

  a_inv_pool :
  assert property (@(posedge clk) disable iff (!rst_n) !in_pool_q || hit_watched_q);
`endif

  // Dead posts. One seen dead at the port is taken in the next cycle at the latest, room or not,
  // and leaves nothing behind in stage 1.
  logic post_dead;
  assign post_dead = ctx_work_dead(ctx_keys[post.send.ctx], post.send.inc);

  logic dead_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_waiting_q <= 1'b0;
    end else begin
      dead_waiting_q <= post_valid && post_dead && !post_ready;
    end
  end

  a_dead_post_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) !dead_waiting_q || post_ready);

  a_dead_post_commits_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((u_match.op_m1 == 2'd2) && u_match.post_dead_m1) ||
      !(init_valid || u_match.send_push_m1 || claim_valid || u_match.set_recv_valid_m1 ||
        u_match.set_send_valid_m1 || u_match.set_received_m1 || match_done_valid ||
        mismatch_valid));

  c_dead_post_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_match.post_drop && (32'(u_match.u_release.local_fill) == 4));

`ifdef KILLS
  // Once a context's registered kill has entered, it has no receive, send-table or early-send
  // bit. No post of it commits live from the cycle the kill arrives, whichever cycle its key
  // turned in.
  logic [N_CTX-1:0] killed_with_bits;

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      killed_with_bits[c] = killed_once_q[c] &&
          ((u_match.recv_valid_q[c*N_PAIRS+:N_PAIRS] | u_match.send_valid_q[c*N_PAIRS+:N_PAIRS] |
            u_match.early_q[c*N_PAIRS+:N_PAIRS]) != '0);
    end
  end

  // induction invariants of the harness's kill state
  a_inv_kill_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((killed_once_q | killing_q) & ~seen_once_q) == '0 && (!kill_q || seen_once_q[kill_ctx_q]));

  a_kill_clears_tables :
  assert property (@(posedge clk) disable iff (!rst_n) killed_with_bits == '0);

  a_no_live_post_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((u_match.op_m1 == 2'd2) && !u_match.killed_m1) ||
      !(seen_once_q[u_match.post_ctx_m1] || arrive_hot[u_match.post_ctx_m1]));
`endif

  // From the admission of a context until a post of it commits, it has no receive, send-table or
  // early-send bit, whatever its slot held before.
  logic [N_CTX-1:0] admitted_q;
  logic [N_CTX-1:0] admit_hot;
  logic [N_CTX-1:0] commit_hot;
  logic [N_CTX-1:0] admitted_with_bits;

  assign admit_hot = snap_valid ? (N_CTX'(1) << snap.ctx) : '0;
  assign commit_hot = ((u_match.op_m1 == 2'd2) && !u_match.killed_m1) ?
      (N_CTX'(1) << u_match.post_ctx_m1) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_q <= '0;
    end else begin
      admitted_q <= (admitted_q & ~commit_hot) | admit_hot;
    end
  end

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      admitted_with_bits[c] = admitted_q[c] &&
          ((u_match.recv_valid_q[c*N_PAIRS+:N_PAIRS] | u_match.send_valid_q[c*N_PAIRS+:N_PAIRS] |
            u_match.early_q[c*N_PAIRS+:N_PAIRS]) != '0);
    end
  end

  a_admit_clears_slot :
  assert property (@(posedge clk) disable iff (!rst_n) admitted_with_bits == '0);

  // Counter events of an arrival at its decision. A retry makes exactly one, RETRY_RCVD while its
  // context is present, and so does data whose context has gone since the receive parser, which
  // is answered unless it is an older generation's.
  logic arrive_m1;
  logic gone_m1;
  logic retry_m1;
  logic gone_data_m1;
  cnt_idx_e gone_idx;

  assign arrive_m1 = (u_match.op_m1 == 2'd1);
  assign gone_m1 = arrive_m1 && u_match.rx_hdr_m1.ctx_hit && !u_match.rx_ctx_present_m1;
  assign retry_m1 = arrive_m1 && (u_match.rx_hdr_m1.rx_class == RXC_RETRY);
  assign gone_data_m1 = gone_m1 && (u_match.rx_hdr_m1.rx_class == RXC_CTX_DATA);

  always_comb begin
    if (u_match.rx_hdr_m1.rx_class == RXC_RETRY) begin
      gone_idx = u_match.rx_hdr_m1.comm_valid ? CNT_STALE_DROP : CNT_INVALID_COMM;
    end else if (!u_match.rx_hdr_m1.comm_valid) begin
      gone_idx = CNT_INVALID_COMM;
    end else begin
      gone_idx = u_match.rx_hdr_m1.gen_active ? CNT_SEQ_DROP : CNT_STALE_DROP;
    end
  end

  a_retry_one_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !retry_m1 || (u_match.cnt_first_m1.valid && !u_match.cnt_second_m1.valid &&
      (u_match.cnt_first_m1.idx == (gone_m1 ? gone_idx : CNT_RETRY_RCVD)) && !u_match.ctl_push));

  a_gone_data_one_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gone_data_m1 || (u_match.cnt_first_m1.valid && !u_match.cnt_second_m1.valid &&
      (u_match.cnt_first_m1.idx == gone_idx) && !admit_valid && !u_match.accept_m1 &&
      (u_match.ctl_push == (gone_idx != CNT_STALE_DROP))));

  c_gone_data_answered :
  cover property (@(posedge clk) disable iff (!rst_n) gone_data_m1 && u_match.ctl_push);

  // reachability
  c_post_first :
  cover property (@(posedge clk) disable iff (!rst_n) arrive_watched_m1 && u_match.accept_m1);

  c_arrival_first :
  cover property (@(posedge clk) disable iff (!rst_n) post_watched_m1 && claim_valid);

  c_admit_after_post :
  cover property (@(posedge clk) disable iff (!rst_n) snap_valid && $past(
      u_match.op_m1 == 2'd2 && !u_match.killed_m1 && u_match.post_ctx_m1 == snap.ctx
  ));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) post_watched_m1 && claim_valid && $past(
      arrive_watched_m1
  ));

endmodule
