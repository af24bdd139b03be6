// Assertions of the match pipeline, of the sequencer's use of the send table, of early sends, of
// dead posts and of the counter events of arrivals
module erm_uxp_match_chk
  import erm_pkg::*;
#(
    localparam int unsigned N_SLOTS = N_CTX * N_PAIRS,
    localparam int unsigned SLOT_W  = CTX_W + PAIR_W
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic            [        1:0] op_m1,
    // only the class, context, key, handle and communicator state of an arrival are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_rx_hdr_t                   rx_hdr_m1,
    input erm_cnt_evt_t                  cnt_first_m1,
    input erm_cnt_evt_t                  cnt_second_m1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          accept_m1,
    input logic                          admit_m1,
    input logic                          ctl_push,
    input erm_ctl_pkt_t                  answer_pkt_m1,
    input erm_post_t                     post_m1,
    input logic            [ SLOT_W-1:0] slot_m1,
    input logic                          killed_m1,
    input logic                          slot_hit_m1,
    input logic                          set_recv_valid_m1,
    input logic                          set_received_m1,
    input logic            [ SLOT_W-1:0] received_slot_m1,
    input logic                          set_send_valid_m1,
    input logic            [ SLOT_W-1:0] send_slot_m1,
    input logic            [N_SLOTS-1:0] pair_active,
    input logic                          kill_valid,
    input ctx_id_t                       kill_ctx,
    input logic                          kill_arrive_valid,
    input ctx_id_t                       kill_arrive_ctx,
    input logic            [  N_CTX-1:0] ctx_killing,
    input logic                          snap_valid,
    // only the context of the copy is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_early_snap_t               snap,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          refetch_m1,
    input logic                          retry_ok_m1,
    input logic                          holdoff_push_m1,
    input logic                          pairless_valid,
    input logic                          early_post_m1,
    // only the abort flag and tag of a key are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_ctx_key_t    [  N_CTX-1:0] ctx_keys,
    input logic                          post_valid,
    input logic                          post_ready,
    input erm_post_t                     post,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          post_dead_m0,
    input logic                          post_drop,
    input logic                          post_dead_m1,
    input logic                          send_push_m1,
    input logic                          init_valid,
    input logic                          claim_valid,
    input logic                          match_done_valid,
    input logic                          mismatch_valid,
    input logic            [N_SLOTS-1:0] recv_valid_q,
    input logic            [N_SLOTS-1:0] received_q,
    input logic            [N_SLOTS-1:0] send_valid_q
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  localparam logic [1:0] OP_ARRIVE = 2'd1;
  localparam logic [1:0] OP_POST = 2'd2;
  localparam logic [1:0] OP_RESEND = 2'd3;

  typedef struct packed {
    comm_id_t comm;
    gen_t     gen;
    seq_t     seq;
    step_t    step;
    chunk_t   chunk;
  } key_t;

  // posted receives that wait for their arrival, recorded when the post commits, and receives
  // posted in the present life of their context
  logic [N_SLOTS-1:0] waiting_q;
  logic [N_SLOTS-1:0] posted_q;
  logic [N_SLOTS-1:0] life_end;
  key_t               waiting_key_q  [N_SLOTS];
  logic [ SLOT_W-1:0] post_slot;
  key_t               post_key;
  key_t               arrival_key;
  logic               arrival_posted;

  assign post_slot = {post_m1.recv.ctx, post_m1.recv.chunk[PAIR_W-1:0]};
  assign post_key = '{
          comm: post_m1.send.comm,
          gen: post_m1.send.gen,
          seq: post_m1.send.seq,
          step: post_m1.recv.step,
          chunk: post_m1.recv.chunk
      };
  assign arrival_key = '{
          comm: rx_hdr_m1.hdr.comm,
          gen: rx_hdr_m1.hdr.gen,
          seq: rx_hdr_m1.hdr.seq,
          step: rx_hdr_m1.hdr.step,
          chunk: rx_hdr_m1.hdr.chunk
      };
  assign arrival_posted = (op_m1 == OP_ARRIVE) && !killed_m1 && rx_hdr_m1.ctx_hit &&
      (rx_hdr_m1.rx_class == RXC_CTX_DATA) && waiting_q[slot_m1] &&
      (waiting_key_q[slot_m1] == arrival_key);

  // a life ends at the kill of its context or at the next admission into its slot
  always_comb begin
    for (int s = 0; s < N_SLOTS; s++) begin
      life_end[s] = (kill_valid && (s / N_PAIRS == int'(kill_ctx))) ||
          (snap_valid && (s / N_PAIRS == int'(snap.ctx)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      posted_q  <= '0;
    end else begin
      if (set_received_m1) begin
        waiting_q[received_slot_m1] <= 1'b0;
      end
      if (set_recv_valid_m1 && !(set_received_m1 && received_slot_m1 == post_slot)) begin
        waiting_q[post_slot] <= 1'b1;
      end
      if (set_recv_valid_m1) begin
        posted_q[post_slot] <= 1'b1;
      end
      for (int s = 0; s < N_SLOTS; s++) begin
        if (life_end[s]) begin
          waiting_q[s] <= 1'b0;
          posted_q[s]  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (set_recv_valid_m1) begin
      waiting_key_q[post_slot] <= post_key;
    end
  end

  // An arrival in the cycle after the post's commit reads the table through
  // the stage 1 forwarding, so this also checks that path.
  a_arrival_sees_post :
  assert property (arrival_posted |-> slot_hit_m1);

  // an arrival finds only a receive of its context's present life
  a_hit_present_life :
  assert property ((op_m1 == OP_ARRIVE) && !killed_m1 && slot_hit_m1 |-> posted_q[slot_m1])
  else $error("uxp match: arrival matched a receive posted before its slot was admitted again");

  ctx_id_t post_ctx_m1;
  assign post_ctx_m1 = post_m1.recv.valid ? post_m1.recv.ctx : post_m1.send.ctx;

  // Send-table sharing. A send-table entry belongs to the open pair that wrote it. Early sends
  // take no entry and no pair.
  logic     [N_SLOTS-1:0] sender_open_q;
  pair_id_t               sender_pair_q [N_SLOTS];
  logic                   sender_busy;

  assign sender_busy = sender_open_q[send_slot_m1] &&
      pair_active[{send_slot_m1[SLOT_W-1:PAIR_W], sender_pair_q[send_slot_m1]}];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sender_open_q <= '0;
    end else begin
      for (int s = 0; s < N_SLOTS; s++) begin
        if (kill_valid && (s / N_PAIRS == int'(kill_ctx))) begin
          sender_open_q[s] <= 1'b0;
        end else if (set_send_valid_m1 && send_slot_m1 == SLOT_W'(s)) begin
          sender_open_q[s] <= 1'b1;
        end else if (!pair_active[{SLOT_W'(s)>>PAIR_W, sender_pair_q[s]}]) begin
          sender_open_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (set_send_valid_m1) begin
      sender_pair_q[send_slot_m1] <= post_m1.send.pair;
    end
  end

  a_send_slot_shared :
  assert property (set_send_valid_m1 |-> !sender_busy);

  a_early_post_alone :
  assert property ((op_m1 == OP_POST) && early_post_m1 |-> !post_m1.recv.valid);

  a_early_post_no_pair :
  assert property ((op_m1 == OP_POST) && early_post_m1 |-> !init_valid && !set_send_valid_m1);

  // Early sends per slot, kept here with the whole chunk number: set by the early post, cleared
  // by a post of another chunk in the slot, by the context's admission and by its kill.
  logic         [N_SLOTS-1:0] early_open_q;
  chunk_t                     early_chunk_q  [N_SLOTS];
  logic         [ SLOT_W-1:0] post_slot_any;
  chunk_t                     post_chunk_any;
  logic                       post_commit;
  logic         [ SLOT_W-1:0] retry_slot;
  // only the abort flag, valid bit and tag of a key are checked
  /* verilator lint_off UNUSEDSIGNAL */
  erm_ctx_key_t               retry_key;
  erm_ctx_key_t               retry_key_m0;
  erm_ctx_key_t               resend_key;
  erm_ctx_key_t [  N_CTX-1:0] ctx_keys_m0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       retry_live_m0;
  logic                       retry_kept_m1;

  assign post_commit = (op_m1 == OP_POST) && !killed_m1;
  assign post_chunk_any = post_m1.recv.valid ? post_m1.recv.chunk : post_m1.send.chunk;
  assign post_slot_any = {post_ctx_m1, post_chunk_any[PAIR_W-1:0]};
  assign retry_slot = {rx_hdr_m1.ctx, rx_hdr_m1.hdr.chunk[PAIR_W-1:0]};
  assign retry_key = ctx_keys[rx_hdr_m1.ctx];
  assign retry_key_m0 = ctx_keys_m0[rx_hdr_m1.ctx];
  assign retry_live_m0 = retry_key_m0.valid && !retry_key_m0.aborting;
  assign retry_kept_m1 = (retry_key.valid && !retry_key.aborting) || ctx_work_dead(
      retry_key, retry_key_m0.inc
  );
  assign resend_key = ctx_keys[post_m1.send.ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_open_q <= '0;
    end else begin
      for (int s = 0; s < N_SLOTS; s++) begin
        if ((kill_valid && (s / N_PAIRS == int'(kill_ctx))) ||
            (snap_valid && (s / N_PAIRS == int'(snap.ctx)))) begin
          early_open_q[s] <= 1'b0;
        end else if (post_commit && post_slot_any == SLOT_W'(s)) begin
          if (early_post_m1) begin
            early_open_q[s] <= 1'b1;
          end else if (early_chunk_q[s] != post_chunk_any) begin
            early_open_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  // The matcher takes an arrival's liveness from the key in stage 0. A key that starts to abort
  // in the arrival's stage 1 is not seen there, and the kill follows at least a cycle later.
  always_ff @(posedge clk) begin
    ctx_keys_m0 <= ctx_keys;
  end

  always_ff @(posedge clk) begin
    if (post_commit && early_post_m1) begin
      early_chunk_q[post_slot_any] <= post_chunk_any;
    end
  end

  // A refetch answers only the early send of the chunk that has the slot, in a context that was
  // live in stage 0 and is not killed by stage 1. Its context may start to abort in stage 1,
  // because the refetch keeps the old tag and the holdoff drops it, but it may not complete.
  a_refetch_early_slot :
  assert property (holdoff_push_m1 && refetch_m1 |->
      early_open_q[retry_slot] && (early_chunk_q[retry_slot] == rx_hdr_m1.hdr.chunk) &&
      (rx_hdr_m1.hdr.step == STEP_DOUBLING_BASE) && rx_hdr_m1.ctx_hit &&
      retry_live_m0 && retry_kept_m1 && !ctx_killing[rx_hdr_m1.ctx] &&
      !(kill_arrive_valid && kill_arrive_ctx == rx_hdr_m1.ctx))
  else
    $error(
        "uxp match: refetch of chunk %0d step %0d without its early send in a live context",
        rx_hdr_m1.hdr.chunk,
        rx_hdr_m1.hdr.step
    );

  // Early posts take no send-table entry and the chunk's later sends name other steps, so a
  // retry is never both a pair resend and a refetch. The pair tracker's owed count relies on it.
  a_refetch_not_pair_resend :
  assert property (holdoff_push_m1 && refetch_m1 |-> !retry_ok_m1);

  // An early resend released from the holdoff queue still belongs to a live context.
  a_refetch_release_live :
  assert property ((op_m1 == OP_RESEND) && send_push_m1 && post_m1.send.early |->
      resend_key.valid && !resend_key.aborting && (resend_key.inc == post_m1.send.inc))
  else $error("uxp match: early resend of context %0d released after its abort", post_m1.send.ctx);

  // every early send and early resend is marked as belonging to no pair
  a_early_pairless :
  assert property (send_push_m1 && post_m1.send.early |-> pairless_valid);

  // Dead posts. One seen dead at the port leaves it in the next cycle at the latest, room or
  // not, and leaves the tables, the pool, the pair tracker and the send queue as they were.
  // only the flags and tag of the key are read
  /* verilator lint_off UNUSEDSIGNAL */
  erm_ctx_key_t port_key;
  /* verilator lint_on UNUSEDSIGNAL */

  assign port_key = ctx_keys[post.send.ctx];

  // the dead flag of the port is only good while the post stands still
  a_post_stable :
  assert property (post_valid && !post_ready |=> post_valid && $stable(post));

  a_post_one_context :
  assert property (post_valid && post.recv.valid |->
      post.recv.ctx == post.send.ctx && post.recv.inc == post.send.inc);

  a_dead_post_leaves :
  assert property (post_valid && post_dead_m0 && !post_ready |=> post_ready)
  else $error("uxp match: dead post of context %0d still at the port", $past(post.send.ctx));

  a_dead_post_commits_nothing :
  assert property ((op_m1 == OP_POST) && post_dead_m1 |->
      killed_m1 && !set_recv_valid_m1 && !set_send_valid_m1 && !set_received_m1 && !send_push_m1 &&
      !init_valid && !claim_valid && !match_done_valid && !mismatch_valid);

  a_dead_post_tables_unchanged :
  assert property ((op_m1 == OP_POST) && post_dead_m1 && !kill_valid && !snap_valid |=> (recv_valid_q == $past(
      recv_valid_q
  )) && (received_q == $past(
      received_q
  )) && (send_valid_q == $past(
      send_valid_q
  )));

  // A post of an earlier life finds its slot still aborting with the tag the abort gave it, because
  // the slot is not admitted again while the post is queued, so its tag cannot come round under
  // it. A post with the current tag belongs to a live context, because nothing is picked for a
  // context once its tag has moved on at the abort.
  a_stale_post_aborting :
  assert property (post_valid && (port_key.inc != post.send.inc) |->
      port_key.aborting && (port_key.inc == post.send.inc + 1'b1))
  else
    $error(
        "uxp match: post of context %0d with tag %0d after the slot was admitted again",
        post.send.ctx,
        post.send.inc
    );

  a_current_post_live :
  assert property (post_valid && (port_key.inc == post.send.inc) |->
      port_key.valid && !port_key.aborting)
  else $error("uxp match: post of context %0d picked after its abort", post.send.ctx);

  // No post of a context commits live from the cycle its kill enters the pipeline until the slot
  // is admitted again, which shows as a key no longer aborting or with a new tag.
  logic [N_CTX-1:0] killed_since_q;
  inc_t             killed_inc_q   [N_CTX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      killed_since_q <= '0;
    end else begin
      for (int c = 0; c < N_CTX; c++) begin
        if (kill_valid && (kill_ctx == ctx_id_t'(c))) begin
          killed_since_q[c] <= 1'b1;
          killed_inc_q[c]   <= ctx_keys[c].inc;
        end else if (!ctx_keys[c].aborting || (ctx_keys[c].inc != killed_inc_q[c])) begin
          killed_since_q[c] <= 1'b0;
        end
      end
    end
  end

  a_no_live_post_after_kill :
  assert property ((op_m1 == OP_POST) && !killed_m1 |-> !killed_since_q[post_ctx_m1])
  else $error("uxp match: post of context %0d committed live after its kill", post_ctx_m1);

  // The kill is registered on its way in, and stage 1 sees it from the cycle it arrives.
  a_no_live_post_at_kill :
  assert property ((op_m1 == OP_POST) && kill_arrive_valid && (kill_arrive_ctx == post_ctx_m1) |->
      killed_m1)
  else $error("uxp match: post of context %0d committed live as its kill arrived", post_ctx_m1);

  // Counter events of arrivals. The context is present when its key in stage 0 still names the
  // header's collective, and aborting when that key or the kill state in stage 1 says so, as the
  // matcher judges it. A retry makes exactly one event, and so does a packet whose context has
  // gone since the receive parser classified it. Data of a present context is delivered, stored,
  // refused or a duplicate when the context runs, and discarded uncounted when it aborts.
  // only the valid and abort flags and the key are read
  /* verilator lint_off UNUSEDSIGNAL */
  erm_ctx_key_t       arrival_key_m0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               arrival_m1;
  logic               arrival_present;
  logic               arrival_aborting;
  logic               arrival_gone;
  logic               arrival_retry;
  logic               arrival_data;
  logic               data_running;
  logic         [1:0] arrival_events;
  cnt_idx_e           gone_idx;
  erm_hdr_t           late_abort_hdr;

  assign arrival_m1 = (op_m1 == OP_ARRIVE);
  assign arrival_key_m0 = ctx_keys_m0[rx_hdr_m1.ctx];
  assign arrival_present = arrival_key_m0.valid && (arrival_key_m0.comm == rx_hdr_m1.hdr.comm) &&
      (arrival_key_m0.gen == rx_hdr_m1.hdr.gen) && (arrival_key_m0.seq == rx_hdr_m1.hdr.seq);
  assign arrival_aborting = arrival_present && (arrival_key_m0.aborting ||
      ctx_killing[rx_hdr_m1.ctx] || (kill_arrive_valid && (kill_arrive_ctx == rx_hdr_m1.ctx)));
  assign arrival_gone = rx_hdr_m1.ctx_hit && !arrival_present;
  assign arrival_retry = arrival_m1 && (rx_hdr_m1.rx_class == RXC_RETRY);
  assign arrival_data = arrival_m1 && (rx_hdr_m1.rx_class == RXC_CTX_DATA);
  assign data_running = (arrival_data && !arrival_gone && !arrival_aborting) ||
      (arrival_m1 && (rx_hdr_m1.rx_class == RXC_UNEXPECTED));
  assign arrival_events = 2'(cnt_first_m1.valid) + 2'(cnt_second_m1.valid);

  // the receive parser's rows without a live context
  always_comb begin
    if (rx_hdr_m1.rx_class == RXC_RETRY) begin
      gone_idx = rx_hdr_m1.comm_valid ? CNT_STALE_DROP : CNT_INVALID_COMM;
    end else if (!rx_hdr_m1.comm_valid) begin
      gone_idx = CNT_INVALID_COMM;
    end else begin
      gone_idx = rx_hdr_m1.gen_active ? CNT_SEQ_DROP : CNT_STALE_DROP;
    end
  end

  always_comb begin
    late_abort_hdr = '0;
    late_abort_hdr.pkt_type = PKT_ABORT;
    late_abort_hdr.comm = rx_hdr_m1.hdr.comm;
    late_abort_hdr.gen = rx_hdr_m1.hdr.gen;
    late_abort_hdr.seq = rx_hdr_m1.hdr.seq;
    late_abort_hdr.reason = ST_PEER_ABORT;
  end

  a_retry_counted_once :
  assert property (arrival_retry |->
      (arrival_events == 2'd1) && cnt_first_m1.valid && !ctl_push &&
      (cnt_first_m1.idx == (arrival_gone ? gone_idx : CNT_RETRY_RCVD)))
  else
    $error(
        "uxp match: retry for context %0d (present %0d) made %0d counter events, first %0d",
        rx_hdr_m1.ctx,
        arrival_present,
        arrival_events,
        cnt_first_m1.idx
    );

  a_retry_resent_live :
  assert property (arrival_retry && (arrival_gone || arrival_aborting) |-> !holdoff_push_m1);

  a_gone_data_counted_once :
  assert property (arrival_data && arrival_gone |->
      (arrival_events == 2'd1) && cnt_first_m1.valid && (cnt_first_m1.idx == gone_idx) &&
      !accept_m1 && !admit_m1 && (ctl_push == (gone_idx != CNT_STALE_DROP)))
  else
    $error(
        "uxp match: data for context %0d, gone since the parser, made %0d counter events, first %0d",
        rx_hdr_m1.ctx,
        arrival_events,
        cnt_first_m1.idx
    );

  // a finished collective's data is answered with an abort, an invalid communicator's with a retry
  a_gone_data_answer :
  assert property (arrival_data && arrival_gone && ctl_push |->
      (answer_pkt_m1.handle == rx_hdr_m1.handle) && ((gone_idx == CNT_SEQ_DROP) ?
      (answer_pkt_m1.hdr == late_abort_hdr) : (answer_pkt_m1.hdr.pkt_type == PKT_RETRY)));

  a_aborting_data_uncounted :
  assert property (arrival_data && arrival_aborting |->
      (arrival_events == 2'd0) && !ctl_push && !accept_m1 && !admit_m1)
  else $error("uxp match: data for aborting context %0d counted or kept", rx_hdr_m1.ctx);

  a_running_data_counted :
  assert property (data_running |-> (accept_m1 || mismatch_valid) ? (arrival_events == 2'd0) :
      (cnt_first_m1.valid && (cnt_first_m1.idx inside {CNT_DUPLICATE, CNT_POOL_ADMIT,
      CNT_RETRY_SENT}) && (cnt_second_m1.valid == (cnt_first_m1.idx == CNT_RETRY_SENT))))
  else
    $error(
        "uxp match: data for context %0d made %0d counter events, first %0d",
        rx_hdr_m1.ctx,
        arrival_events,
        cnt_first_m1.idx
    );

  // the receive parser counts an invalid communicator's packet, and the match answers it
  a_nack_answered :
  assert property (arrival_m1 && (rx_hdr_m1.rx_class == RXC_NACK_ONLY) |->
      (arrival_events == 2'd0) && ctl_push && (answer_pkt_m1.hdr.pkt_type == PKT_RETRY));

  // abort headers are the sequencer's to count
  a_abort_uncounted :
  assert property (arrival_m1 && (rx_hdr_m1.rx_class == RXC_ABORT) |->
      (arrival_events == 2'd0) && !ctl_push);

  c_retry_aborting :
  cover property (arrival_retry && arrival_aborting);

  c_retry_gone :
  cover property (arrival_retry && arrival_gone);

  c_data_gone_answered :
  cover property (arrival_data && arrival_gone && ctl_push);

  c_dead_post_dropped :
  cover property (post_drop);

  c_dead_post_at_stage_1 :
  cover property ((op_m1 == OP_POST) && post_dead_m1);

endmodule
