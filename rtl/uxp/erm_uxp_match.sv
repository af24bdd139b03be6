// Match pipeline. Every decision on a (context, pair) is taken here, one
// operation a cycle: arrival headers, posts and resends after a retry. Stage 0
// picks the operation, reads the posted-receive and send tables and looks the
// key up in the pool, and stage 1 decides, writes the tables and hands the
// payload to the steering, a pool hit to the replay, a send to the builder.
//
// Ordering of an arrival and a post of the same key. A post writes its table
// entry at stage 0 and sets the slot valid at stage 1. An arrival that enters
// stage 0 while the post is in stage 1 reads the entry the post wrote a cycle
// earlier and reads the valid bit in its own stage 1, so it sees the post.
// An arrival one cycle ahead decides at stage 1 before the post gets there,
// and either its new pool entry is forwarded into the post's lookup or its
// retry is already counted in the stamp of the post's send.
//
// An early step-0 send belongs to no pair and takes no send-table entry. Its chunk slot keeps an
// early-send bit until the next chunk of the slot posts, and a retry for halving step 0 of that
// chunk becomes a resend read again from host memory, formed from the context's copy at
// admission. The pair tracker is told at release that neither send counts for a pair.
//
// A post whose context is aborting or whose tag has moved on is dead. It leaves the port without
// waiting for send-queue or replay room and sets no table bit, so the kill never waits for it.
module erm_uxp_match
  import erm_pkg::*;
#(
    localparam int unsigned POOL_ID_W = $clog2(POOL_BLOCKS),
    localparam int unsigned POOL_COUNT_W = $clog2(POOL_BLOCKS + 1),
    localparam int unsigned ENTRY_BLOCKS_W = 5,
    localparam int unsigned STEER_MODE_W = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] retry_holdoff,

    // received headers
    input  logic        rx_valid,
    output logic        header_pop,
    input  logic        rx_first,
    input  logic        rx_last,
    input  erm_rx_hdr_t rx_hdr,
    // The context the header names still holds the header's key (present), and is not aborting
    // either (live).
    input  logic        rx_ctx_present,
    input  logic        rx_ctx_live,

    // posts
    input  logic      post_valid,
    output logic      post_ready,
    input  erm_post_t post,
    input  logic      post_early,

    // Kill state: contexts being killed, with the registered kill included, and the kill that
    // has just arrived at the unit, which only stage 1 sees.
    input logic         [N_CTX-1:0] ctx_killing,
    input logic                     kill_valid,
    input ctx_id_t                  kill_ctx,
    input logic                     kill_arrive_valid,
    input ctx_id_t                  kill_arrive_ctx,
    input erm_ctx_key_t [N_CTX-1:0] ctx_keys,

    // context copy for early-send refetches, written at admission
    input logic            snap_valid,
    input erm_early_snap_t snap,

    // pair state
    input  logic          [N_CTX*N_PAIRS-1:0] pair_active,
    output logic                              init_valid,
    output ctx_id_t                           init_ctx,
    output pair_id_t                          init_pair,
    output logic                              init_recv,
    output logic                              init_send,
    output logic                              init_early,
    output logic                              owe_valid,
    output ctx_id_t                           owe_ctx,
    output pair_id_t                          owe_pair,
    output logic                              match_done_valid,
    output erm_dma_done_t                     match_done,
    output logic                              pairless_valid,
    output ctx_id_t                           pairless_ctx,
    output pair_id_t                          pairless_pair,
    input  logic          [        N_CTX-1:0] ctx_writing,
    output logic                              mismatch_valid,
    output ctx_id_t                           mismatch_ctx,

    // payload steering
    input  logic                         steer_idle,
    output logic                         steer_start,
    output logic      [STEER_MODE_W-1:0] steer_mode,
    output erm_recv_t                    steer_recv,

    // pool
    output logic                            lookup_valid,
    output logic                            lookup_post,
    input  logic                            pool_hit_m1,
    input  logic       [     POOL_ID_W-1:0] pool_hit_id_m1,
    input  dtype_e                          pool_hit_dtype_m1,
    input  redop_e                          pool_hit_op_m1,
    input  logic                            pool_hit_narrow_m1,
    input  pkt_bytes_t                      pool_hit_bytes_m1,
    input  logic       [  POOL_COUNT_W-1:0] pool_comm_blocks_m1,
    input  logic       [  POOL_COUNT_W-1:0] pool_free_blocks,
    input  logic                            pool_entry_free,
    output logic                            admit_valid,
    output erm_hdr_t                        admit_hdr,
    output logic       [ENTRY_BLOCKS_W-1:0] admit_blocks,
    output logic                            admit_payload,
    output logic                            claim_valid,
    output logic       [     POOL_ID_W-1:0] claim_id,
    output logic                            claim_release,

    // replay jobs
    input  logic      replay_room,
    output logic      replay_push,
    output erm_recv_t replay_recv,

    // packets
    output logic                     host_send_valid,
    input  logic                     host_send_ready,
    output erm_send_t                host_send,
    output logic                     local_send_valid,
    input  logic                     local_send_ready,
    output erm_send_t                local_send,
    output send_ahead_t              local_ahead,
    input  logic                     host_start,
    output logic                     early_room,
    output logic         [N_CTX-1:0] ctx_queued,
    output logic                     ctl_valid,
    input  logic                     ctl_ready,
    output erm_ctl_pkt_t             ctl,

    // stale drops freed by the pool, merged into the counter events
    input  logic     stale_valid,
    input  comm_id_t stale_comm,
    output logic     stale_ready,

    output erm_cnt_evt_t cnt_evt
);

  localparam int unsigned N_SLOTS = N_CTX * N_PAIRS;
  localparam int unsigned SLOT_W = CTX_W + PAIR_W;
  localparam int unsigned HOST_SEND_DEPTH = 16;
  localparam int unsigned LOCAL_SEND_DEPTH = 4;
  localparam int unsigned HOST_CNT_W = $clog2(HOST_SEND_DEPTH + 1);
  localparam int unsigned LOCAL_CNT_W = $clog2(LOCAL_SEND_DEPTH + 1);
  localparam int unsigned CHUNK_SHIFT_BASE = 10;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned CTL_DEPTH = 4;
  localparam int unsigned CTL_PTR_W = $clog2(CTL_DEPTH);
  localparam int unsigned CTL_CNT_W = $clog2(CTL_DEPTH + 1);
  localparam int unsigned HOLDOFF_DEPTH = 8;
  localparam int unsigned CNT_DEPTH = 8;
  localparam int unsigned CNT_PTR_W = $clog2(CNT_DEPTH);
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned BLOCK_SHIFT = 10;

  // steering modes, shared with erm_uxp_steer
  localparam logic [STEER_MODE_W-1:0] STEER_COMBINE = 2'd1;
  localparam logic [STEER_MODE_W-1:0] STEER_DISCARD = 2'd2;
  localparam logic [STEER_MODE_W-1:0] STEER_POOL = 2'd3;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [N_SLOTS-1:0] slot_vec_t;

  typedef enum logic [1:0] {
    OP_NONE,
    OP_ARRIVE,
    OP_POST,
    OP_RESEND
  } match_op_e;

  typedef struct packed {
    comm_id_t comm;
    gen_t     gen;
    seq_t     seq;
  } ctx_key_t;

  // A context is reused by later collectives, so a posted receive keeps the
  // key of its collective and an arrival of another collective never hits it.
  typedef struct packed {
    ctx_key_t  key;
    erm_recv_t recv;
  } recv_slot_t;

  // stage 0
  logic arrive_ok;
  logic post_ok;
  logic resend_ok;
  logic prefer_post_q;
  match_op_e op_m0;
  slot_t rx_slot;
  slot_t post_recv_slot;
  slot_t post_send_slot;
  logic post_dead_m0;
  logic post_dead_q;
  logic post_drop;
  logic post_host_m0;
  logic resend_host_m0;
  logic host_room_m0;
  logic local_room_m0;
  logic post_room_m0;
  logic post_local_q;
  slot_vec_t admit_mask;
  slot_vec_t early_clear_mask;

  // stage 1
  match_op_e op_m1;
  logic host_maybe_m1;
  logic local_maybe_m1;
  logic early_m1;
  inc_t rx_key_inc_m1;
  erm_early_snap_t snap_m1;
  logic early_post_m1;
  chunk_t post_chunk_m1;
  logic refetch_m1;
  logic [SHIFT_W-1:0] chunk_shift_m1;
  addr_t refetch_offset_m1;
  erm_send_t refetch_send_m1;
  slot_vec_t early_set_hot;
  slot_vec_t early_post_hot;
  logic kill_arrive_hit_m1;
  ctx_id_t ctx_m0;
  ctx_id_t ctx_m1;
  logic killing_m1;
  erm_rx_hdr_t rx_hdr_m1;
  logic rx_ctx_present_m1;
  logic rx_ctx_live_m1;
  logic rx_payload_m1;
  erm_post_t post_m1;
  logic post_early_m1;
  logic post_dead_m1;
  slot_t slot_m1;
  logic recv_valid_m1;
  logic received_m1;
  logic send_valid_m1;
  recv_slot_t recv_slot_entry_m1;
  erm_recv_t recv_entry_m1;
  erm_send_t send_entry_m1;
  logic recv_key_hit_m1;
  logic send_key_hit_m1;
  ctx_id_t post_ctx_m1;
  logic killed_m1;
  logic slot_hit_m1;
  logic older_m1;
  logic mismatch_m1;
  logic accept_m1;
  logic duplicate_m1;
  logic unmatched_m1;
  logic pool_room_m1;
  logic admit_m1;
  logic refuse_m1;
  logic pool_full_m1;
  logic ctx_gone_m1;
  logic gone_data_m1;
  logic late_abort_m1;
  logic late_nack_m1;
  logic answer_m1;
  logic retry_key_m1;
  logic retry_ok_m1;
  logic [ENTRY_BLOCKS_W-1:0] blocks_m1;
  logic [POOL_COUNT_W:0] quota_left_m1;
  logic claim_m1;
  logic claim_mismatch_m1;
  logic set_received_m1;
  slot_t received_slot_m1;
  logic set_recv_valid_m1;
  slot_t recv_slot_m1;
  logic set_send_valid_m1;
  slot_t send_slot_m1;
  slot_vec_t recv_set_hot;
  slot_vec_t received_set_hot;
  slot_vec_t send_set_hot;
  erm_ctl_pkt_t answer_pkt_m1;
  erm_send_t send_push_beat_m1;
  erm_send_t send_m1_next;
  erm_send_t send_push_beat_next;
  logic send_push_m1;
  logic holdoff_push_m1;
  erm_send_t holdoff_send_m1;
  erm_cnt_evt_t cnt_first_m1;
  erm_cnt_evt_t cnt_second_m1;

  // tables
  slot_vec_t recv_valid_q;
  slot_vec_t received_q;
  slot_vec_t send_valid_q;
  slot_vec_t early_q;
  slot_vec_t early_tag_q;
  slot_vec_t kill_mask;
  logic [STAMP_W-1:0] answers_decided_q;

  // queues
  logic [HOST_CNT_W-1:0] host_fill;
  logic [LOCAL_CNT_W-1:0] local_fill;
  logic ctl_push_ready;
  logic [CTL_CNT_W-1:0] ctl_fill;
  erm_ctl_pkt_t ctl_q[CTL_DEPTH];
  erm_ctl_pkt_t ctl_head_q;
  logic [CTL_PTR_W-1:0] ctl_write_q;
  logic [CTL_PTR_W-1:0] ctl_read_q;
  logic [CTL_PTR_W-1:0] ctl_read_next;
  logic ctl_push;
  logic ctl_pop;
  logic holdoff_host_room;
  logic holdoff_local_room;
  logic [$clog2(HOLDOFF_DEPTH+1)-1:0] holdoff_host_fill;
  logic [$clog2(HOLDOFF_DEPTH+1)-1:0] holdoff_local_fill;
  logic [$clog2(2*HOLDOFF_DEPTH+1)-1:0] holdoff_fill;
  logic holdoff_host_due;
  logic holdoff_local_due;
  logic holdoff_host_dead;
  logic holdoff_local_dead;
  logic resend_dead_m0;
  logic resend_dead_m1;
  erm_send_t holdoff_host_send;
  erm_send_t holdoff_local_send;
  erm_send_t holdoff_send;
  logic holdoff_host_m1;
  logic host_resend_ok;
  logic local_resend_ok;
  logic prefer_host_resend_q;
  erm_cnt_evt_t cnt_queue_q[CNT_DEPTH];
  logic [CNT_PTR_W-1:0] cnt_write_q;
  logic [CNT_PTR_W-1:0] cnt_read_q;
  logic [CNT_PTR_W:0] cnt_fill_q;
  logic [1:0] cnt_pushes;
  logic cnt_pop;
  logic stale_turn_q;
  logic unused_match;

  function automatic slot_t slot_of(ctx_id_t ctx, logic [PAIR_W-1:0] chunk_low);
    return {ctx, chunk_low};
  endfunction

  // the release path a send takes, as the packet builder sorts its queues
  function automatic logic host_path(send_src_e src, pkt_bytes_t bytes);
    return (src == SRC_HOST) && (bytes != '0);
  endfunction

  // operation choice
  // Room is counted against what the operation now in stage 1 might push, not
  // what it will, to keep its decision off the stage 0 timing path.
  assign arrive_ok = rx_valid && rx_first && steer_idle &&
      (32'(ctl_fill) + 32'(op_m1 == OP_ARRIVE) < CTL_DEPTH) &&
      (32'(holdoff_host_fill) + 32'(op_m1 == OP_ARRIVE) < HOLDOFF_DEPTH) &&
      (32'(holdoff_local_fill) + 32'(op_m1 == OP_ARRIVE) < HOLDOFF_DEPTH) &&
      (32'(cnt_fill_q) + 4 <= CNT_DEPTH);
  // Each release path has its own room, so a post whose send is local never waits for host room.
  assign host_room_m0 = (32'(host_fill) + 32'(host_maybe_m1) < HOST_SEND_DEPTH);
  assign local_room_m0 = (32'(local_fill) + 32'(local_maybe_m1) < LOCAL_SEND_DEPTH);
  assign post_host_m0 = host_path(post.send.src, post.send.bytes);
  // A post's own fields stay off the path to the ready. Without host room a post waits a cycle,
  // and a post still at the port then goes on local room alone if it has no host payload, as a
  // flop has found. A post not taken stays at the port, so the flag holds for the next cycle.
  assign post_room_m0 = local_room_m0 && (host_room_m0 || post_local_q);
  assign post_ok = post_valid && !post_dead_q && replay_room && post_room_m0;

  // Resends wait on two holdoff queues, one per release path, and take turns when both are due.
  assign host_resend_ok = holdoff_host_due && host_room_m0;
  assign local_resend_ok = holdoff_local_due && local_room_m0;
  assign resend_host_m0 = host_resend_ok && (!local_resend_ok || prefer_host_resend_q);
  assign resend_ok = host_resend_ok || local_resend_ok;
  assign holdoff_send = resend_host_m0 ? holdoff_host_send : holdoff_local_send;
  // A head whose context died in the cycle of its offer is dropped in stage 1 like a killed one.
  assign resend_dead_m0 = resend_host_m0 ? holdoff_host_dead : holdoff_local_dead;

  always_comb begin
    op_m0 = OP_NONE;
    if (resend_ok) begin
      op_m0 = OP_RESEND;
    end else if (arrive_ok && (!post_ok || !prefer_post_q)) begin
      op_m0 = OP_ARRIVE;
    end else if (post_ok) begin
      op_m0 = OP_POST;
    end
  end

  assign post_ready = (op_m0 == OP_POST) || post_drop;
  assign header_pop = (op_m0 == OP_ARRIVE);

  // dead posts
  // The key read only reaches flops, so it stays off the pool lookup, the table writes and the
  // loop through the sequencer's post queue. The flag is good for the next cycle only because a
  // post not taken stays at the port and a queued post never turns live again, its slot being
  // kept from admission until the post has left. A dead post that wins stage 0 in its first cycle
  // may write a table entry, but stage 1 drops it like a killed post, so no valid bit is set.
  assign post_dead_m0 = ctx_work_dead(ctx_keys[post.send.ctx], post.send.inc);
  assign post_drop = post_valid && post_dead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_dead_q  <= 1'b0;
      post_local_q <= 1'b0;
    end else begin
      post_dead_q  <= post_valid && post_dead_m0 && !post_ready;
      post_local_q <= post_valid && !(post.send.valid && post_host_m0) && !post_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_post_q <= 1'b0;
    end else if (op_m0 == OP_ARRIVE || op_m0 == OP_POST) begin
      prefer_post_q <= (op_m0 == OP_ARRIVE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_host_resend_q <= 1'b0;
    end else if (op_m0 == OP_RESEND) begin
      prefer_host_resend_q <= !resend_host_m0;
    end
  end

  // Pool lookup, of the header's key for an arrival and of (send comm, gen, seq, receive step,
  // chunk) for a post. The pool takes both keys from the ports.
  assign lookup_valid = (op_m0 == OP_ARRIVE) || (op_m0 == OP_POST);
  assign lookup_post = (op_m0 == OP_POST);

  // stage 0 table reads
  assign rx_slot = slot_of(rx_hdr.ctx, rx_hdr.hdr.chunk[PAIR_W-1:0]);
  assign post_recv_slot = slot_of(post.recv.ctx, post.recv.chunk[PAIR_W-1:0]);
  assign post_send_slot = slot_of(post.send.ctx, post.send.chunk[PAIR_W-1:0]);
  assign kill_mask = kill_valid ? (slot_vec_t'({N_PAIRS{1'b1}}) << {kill_ctx, pair_id_t'(0)}) : '0;
  assign admit_mask = snap_valid ? (slot_vec_t'({N_PAIRS{1'b1}}) << {snap.ctx, pair_id_t'(0)}) : '0;
  assign early_clear_mask = kill_mask | admit_mask;

  erm_ram_1r1w #(
      .WIDTH($bits(recv_slot_t)),
      .DEPTH(N_SLOTS)
  ) u_recv_table (
      .clk    (clk),
      .wr_en  (op_m0 == OP_POST && post.recv.valid),
      .wr_addr(post_recv_slot),
      .wr_data({post.send.comm, post.send.gen, post.send.seq, post.recv}),
      .rd_en  (op_m0 == OP_ARRIVE),
      .rd_addr(rx_slot),
      .rd_data(recv_slot_entry_m1)
  );

  assign recv_entry_m1 = recv_slot_entry_m1.recv;

  erm_ram_1r1w #(
      .WIDTH($bits(erm_send_t)),
      .DEPTH(N_SLOTS)
  ) u_send_table (
      .clk    (clk),
      .wr_en  (op_m0 == OP_POST && post.send.valid && !post.send.early),
      .wr_addr(post_send_slot),
      .wr_data(post.send),
      .rd_en  (op_m0 == OP_ARRIVE),
      .rd_addr(rx_slot),
      .rd_data(send_entry_m1)
  );

  // context copies for refetches, read by arrivals
  erm_ram_1r1w #(
      .WIDTH($bits(erm_early_snap_t)),
      .DEPTH(N_CTX)
  ) u_snap_table (
      .clk    (clk),
      .wr_en  (snap_valid),
      .wr_addr(snap.ctx),
      .wr_data(snap),
      .rd_en  (op_m0 == OP_ARRIVE),
      .rd_addr(rx_hdr.ctx),
      .rd_data(snap_m1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_m1 <= OP_NONE;
      host_maybe_m1 <= 1'b0;
      local_maybe_m1 <= 1'b0;
    end else begin
      op_m1 <= op_m0;
      host_maybe_m1 <= ((op_m0 == OP_POST) && post.send.valid && post_host_m0) ||
          ((op_m0 == OP_RESEND) && resend_host_m0);
      local_maybe_m1 <= ((op_m0 == OP_POST) && post.send.valid && !post_host_m0) ||
          ((op_m0 == OP_RESEND) && !resend_host_m0);
    end
  end

  always_ff @(posedge clk) begin
    if (op_m0 != OP_NONE) begin
      rx_hdr_m1 <= rx_hdr;
      rx_ctx_present_m1 <= rx_ctx_present;
      rx_ctx_live_m1 <= rx_ctx_live;
      rx_payload_m1 <= !rx_last;
      post_m1.recv <= post.recv;
      post_early_m1 <= post_early;
      post_dead_m1 <= post_dead_m0;
      slot_m1 <= rx_slot;
      rx_key_inc_m1 <= ctx_keys[rx_hdr.ctx].inc;
      resend_dead_m1 <= resend_dead_m0;
      ctx_m1 <= ctx_m0;
    end
    post_m1.send <= send_m1_next;
  end

  // the send that stage 1 holds in the next cycle, for the release paths' port register
  always_comb begin
    send_m1_next = post_m1.send;
    if (op_m0 == OP_RESEND) begin
      send_m1_next = holdoff_send;
    end else if (op_m0 != OP_NONE) begin
      send_m1_next = post.send;
    end
  end

  // stage 1: arrivals

  // The context of the operation, chosen in stage 0, so that stage 1 reads the killing bit and
  // decodes a post's slots straight from a register. A post names its receive's context, or its
  // send's if it has no receive.
  always_comb begin
    case (op_m0)
      OP_ARRIVE: ctx_m0 = rx_hdr.ctx;
      OP_RESEND: ctx_m0 = holdoff_send.ctx;
      default:   ctx_m0 = post.recv.valid ? post.recv.ctx : post.send.ctx;
    endcase
  end

  assign post_ctx_m1 = ctx_m1;
  assign killing_m1  = ctx_killing[ctx_m1];

  // The kill that arrives now is compared, not decoded, because it comes straight from the port.
  always_comb begin
    case (op_m1)
      OP_ARRIVE: begin
        kill_arrive_hit_m1 = kill_arrive_valid && (kill_arrive_ctx == rx_hdr_m1.ctx);
        killed_m1 = rx_hdr_m1.ctx_hit && (killing_m1 || kill_arrive_hit_m1 || !rx_ctx_live_m1);
      end
      OP_POST: begin
        kill_arrive_hit_m1 = kill_arrive_valid && (kill_arrive_ctx == post_ctx_m1);
        killed_m1 = killing_m1 || kill_arrive_hit_m1 || post_dead_m1;
      end
      OP_RESEND: begin
        kill_arrive_hit_m1 = kill_arrive_valid && (kill_arrive_ctx == post_m1.send.ctx);
        killed_m1 = killing_m1 || kill_arrive_hit_m1 || resend_dead_m1;
      end
      default: begin
        kill_arrive_hit_m1 = 1'b0;
        killed_m1 = 1'b0;
      end
    endcase
  end

  // An arrival whose context has posted its completion since the receive parser classified it
  // takes the parser's rows without a live context, with the communicator state the parser read.
  // Its sequence number was admitted, so data of the active generation is a finished
  // collective's. Everything here comes from stage 1 registers.
  assign ctx_gone_m1 = (op_m1 == OP_ARRIVE) && rx_hdr_m1.ctx_hit && !rx_ctx_present_m1;
  assign gone_data_m1 = ctx_gone_m1 && (rx_hdr_m1.rx_class == RXC_CTX_DATA);
  assign late_abort_m1 = gone_data_m1 && rx_hdr_m1.comm_valid && rx_hdr_m1.gen_active;
  assign late_nack_m1 = gone_data_m1 && !rx_hdr_m1.comm_valid;

  assign recv_key_hit_m1 = (recv_slot_entry_m1.key == ctx_key_t
'{rx_hdr_m1.hdr.comm, rx_hdr_m1.hdr.gen, rx_hdr_m1.hdr.seq}
      );
  assign send_key_hit_m1 = (send_entry_m1.comm == rx_hdr_m1.hdr.comm) &&
      (send_entry_m1.gen == rx_hdr_m1.hdr.gen) && (send_entry_m1.seq == rx_hdr_m1.hdr.seq);
  assign slot_hit_m1 = recv_valid_m1 && recv_key_hit_m1 &&
      (recv_entry_m1.step == rx_hdr_m1.hdr.step) && (recv_entry_m1.chunk == rx_hdr_m1.hdr.chunk);
  assign older_m1 = recv_valid_m1 && recv_key_hit_m1 &&
      (recv_entry_m1.chunk == rx_hdr_m1.hdr.chunk) && (rx_hdr_m1.hdr.step < recv_entry_m1.step);
  assign mismatch_m1 = (recv_entry_m1.dtype != rx_hdr_m1.hdr.dtype) ||
      (recv_entry_m1.narrow != hdr_narrow(
      rx_hdr_m1.hdr
  )) || (recv_entry_m1.op != rx_hdr_m1.hdr.op) ||
      (32'(recv_entry_m1.bytes) != rx_hdr_m1.hdr.payload_bytes);
  assign retry_key_m1 = send_valid_m1 && send_key_hit_m1 &&
      (send_entry_m1.step == rx_hdr_m1.hdr.step) && (send_entry_m1.chunk == rx_hdr_m1.hdr.chunk);
  assign retry_ok_m1 = retry_key_m1 && pair_active[{rx_hdr_m1.ctx, send_entry_m1.pair}];

  // The slot's flags are read in stage 1 from the registered slot. The post, kill and admission of
  // the arrival's stage 0 cycle have landed by then, so they read as stage 0 would with those
  // forwarded, and the 2,048-way reads stay off the ports.
  assign recv_valid_m1 = recv_valid_q[slot_m1];
  assign received_m1 = received_q[slot_m1];
  assign send_valid_m1 = send_valid_q[slot_m1];

  // The early-send bit of the slot, for the chunk the header names. Chunks that share a slot
  // start 32 apart, so bit 5 of the chunk number tells the slot's present chunk from the last.
  assign early_m1 = early_q[slot_m1] && (early_tag_q[slot_m1] == rx_hdr_m1.hdr.chunk[PAIR_W]);

  // A retry for halving step 0 of a chunk whose slot still has its early send is answered from
  // host memory. If the context starts to abort in stage 1, the old tag lets the holdoff drop it.
  assign refetch_m1 = rx_hdr_m1.ctx_hit && early_m1 && (rx_hdr_m1.hdr.step == STEP_DOUBLING_BASE) &&
      ((CHUNK_W + 1)'(rx_hdr_m1.hdr.chunk) < snap_m1.hd_chunks);

  // The given-up half of the chunk, by shifts of the chunk size. FP8 sources hold a quarter of
  // the wire bytes, and the packet carries FP32.
  assign chunk_shift_m1 = SHIFT_W'(CHUNK_SHIFT_BASE) + SHIFT_W'(snap_m1.chunk_code);
  assign refetch_offset_m1 = (addr_t'(rx_hdr_m1.hdr.chunk) << chunk_shift_m1) |
      (snap_m1.give_upper ? (addr_t'(1) << (chunk_shift_m1 - 1'b1)) : '0);

  always_comb begin
    refetch_send_m1 = '0;
    refetch_send_m1.valid = 1'b1;
    refetch_send_m1.ctx = rx_hdr_m1.ctx;
    refetch_send_m1.pair = rx_hdr_m1.hdr.chunk[PAIR_W-1:0];
    refetch_send_m1.handle = rx_hdr_m1.handle;
    refetch_send_m1.comm = rx_hdr_m1.hdr.comm;
    refetch_send_m1.gen = rx_hdr_m1.hdr.gen;
    refetch_send_m1.seq = rx_hdr_m1.hdr.seq;
    refetch_send_m1.step = STEP_DOUBLING_BASE;
    refetch_send_m1.chunk = rx_hdr_m1.hdr.chunk;
    refetch_send_m1.dtype = snap_m1.dtype;
    refetch_send_m1.op = snap_m1.op;
    refetch_send_m1.ftz = snap_m1.ftz;
    refetch_send_m1.src_rank = snap_m1.src_rank;
    refetch_send_m1.bytes = pkt_bytes_t'(1) << (chunk_shift_m1 - 1'b1);
    refetch_send_m1.src = SRC_HOST;
    refetch_send_m1.src_addr = snap_m1.src_addr +
        (is_fp8(snap_m1.dtype) ? (refetch_offset_m1 >> 2) : refetch_offset_m1);
    refetch_send_m1.resend = 1'b1;
    refetch_send_m1.early = 1'b1;
    refetch_send_m1.inc = rx_key_inc_m1;
    refetch_send_m1.narrow = is_fp8(snap_m1.dtype) && snap_m1.narrow;
    refetch_send_m1.host_dtype = snap_m1.dtype;
  end

  // The pool takes the whole payload or nothing, within the quota and the free blocks. A
  // header-only entry counts one block, which it never fills, so a quota bounds those entries too.
  assign blocks_m1 = (rx_hdr_m1.hdr.payload_bytes == '0) ? ENTRY_BLOCKS_W'(1) :
      ENTRY_BLOCKS_W'((rx_hdr_m1.hdr.payload_bytes + 32'((1 << BLOCK_SHIFT) - 1)) >> BLOCK_SHIFT);
  // The quota left after this packet comes from registers, so the communicator's blocks, which
  // come late from the pool, meet a compare alone.
  assign quota_left_m1 = (POOL_COUNT_W + 1)'(rx_hdr_m1.quota_blocks) -
      (POOL_COUNT_W + 1)'(blocks_m1);
  assign pool_room_m1 = (rx_hdr_m1.quota_blocks != '0) &&
      ((POOL_COUNT_W + 1)'(blocks_m1) <= (POOL_COUNT_W + 1)'(rx_hdr_m1.quota_blocks)) &&
      ((POOL_COUNT_W + 1)'(pool_comm_blocks_m1) <= quota_left_m1) &&
      (POOL_COUNT_W'(blocks_m1) <= pool_free_blocks) && pool_entry_free;

  always_comb begin
    accept_m1 = 1'b0;
    duplicate_m1 = 1'b0;
    unmatched_m1 = 1'b0;
    refuse_m1 = 1'b0;
    if (op_m1 == OP_ARRIVE && !killed_m1) begin
      case (rx_hdr_m1.rx_class)
        RXC_CTX_DATA: begin
          if (slot_hit_m1 && !received_m1) begin
            accept_m1 = !mismatch_m1;
          end else if (slot_hit_m1 || older_m1) begin
            duplicate_m1 = 1'b1;
          end else begin
            unmatched_m1 = 1'b1;
          end
        end
        RXC_UNEXPECTED: unmatched_m1 = 1'b1;
        RXC_NACK_ONLY: refuse_m1 = 1'b1;
        default: ;
      endcase
      if (unmatched_m1) begin
        if (pool_hit_m1) begin
          duplicate_m1 = 1'b1;
        end else if (!pool_room_m1) begin
          refuse_m1 = 1'b1;
        end
      end
    end
  end

  assign admit_m1 = unmatched_m1 && !pool_hit_m1 && pool_room_m1;
  assign pool_full_m1 = unmatched_m1 && !pool_hit_m1 && !pool_room_m1;

  assign admit_valid = admit_m1;
  assign admit_hdr = rx_hdr_m1.hdr;
  assign admit_blocks = blocks_m1;
  assign admit_payload = rx_payload_m1;

  // stage 1: posts that find their arrival in the pool
  assign claim_m1 = (op_m1 == OP_POST) && !killed_m1 && post_m1.recv.valid && pool_hit_m1;
  assign claim_mismatch_m1 = (pool_hit_dtype_m1 != post_m1.recv.dtype) ||
      (pool_hit_narrow_m1 != post_m1.recv.narrow) ||
      (pool_hit_op_m1 != post_m1.recv.op) || (pool_hit_bytes_m1 != post_m1.recv.bytes);
  assign claim_valid = claim_m1;
  assign claim_id = pool_hit_id_m1;
  assign claim_release = claim_mismatch_m1 || (pool_hit_bytes_m1 == '0);
  assign replay_push = claim_m1 && !claim_release;
  assign replay_recv = post_m1.recv;

  always_comb begin
    mismatch_valid = 1'b0;
    mismatch_ctx   = rx_hdr_m1.ctx;
    if (op_m1 == OP_ARRIVE && !killed_m1 && rx_hdr_m1.rx_class == RXC_CTX_DATA && slot_hit_m1 &&
        !received_m1 && mismatch_m1) begin
      mismatch_valid = 1'b1;
    end
    if (claim_m1 && claim_mismatch_m1) begin
      mismatch_valid = 1'b1;
      mismatch_ctx   = post_ctx_m1;
    end
  end

  // payload behind the header
  assign steer_start = (op_m1 == OP_ARRIVE) && rx_payload_m1;
  assign steer_mode  = accept_m1 ? STEER_COMBINE : admit_m1 ? STEER_POOL : STEER_DISCARD;
  assign steer_recv  = recv_entry_m1;

  // Retry for a refused arrival, with the rank of the communicator's active entry as the receive
  // parser found it (0 for an invalid communicator). The context's own rank can be that of an
  // older generation. Data of a finished collective is answered with an abort from rank 0, as
  // the receive parser answers it.
  always_comb begin
    answer_pkt_m1 = '0;
    answer_pkt_m1.handle = rx_hdr_m1.handle;
    if (late_abort_m1) begin
      answer_pkt_m1.hdr.pkt_type = PKT_ABORT;
      answer_pkt_m1.hdr.comm = rx_hdr_m1.hdr.comm;
      answer_pkt_m1.hdr.gen = rx_hdr_m1.hdr.gen;
      answer_pkt_m1.hdr.seq = rx_hdr_m1.hdr.seq;
      answer_pkt_m1.hdr.reason = ST_PEER_ABORT;
    end else begin
      answer_pkt_m1.hdr = rx_hdr_m1.hdr;
      answer_pkt_m1.hdr.pkt_type = PKT_RETRY;
      answer_pkt_m1.hdr.flags = '0;
      answer_pkt_m1.hdr.reason = '0;
      answer_pkt_m1.hdr.payload_bytes = '0;
      answer_pkt_m1.hdr.src_rank = rx_hdr_m1.own_rank;
    end
  end

  // table writes
  assign early_post_m1 = post_m1.send.valid && post_m1.send.early;
  assign set_recv_valid_m1 = (op_m1 == OP_POST) && !killed_m1 && post_m1.recv.valid;
  assign recv_slot_m1 = slot_of(post_m1.recv.ctx, post_m1.recv.chunk[PAIR_W-1:0]);
  assign set_send_valid_m1 = (op_m1 == OP_POST) && !killed_m1 && post_m1.send.valid &&
      !early_post_m1;
  assign send_slot_m1 = slot_of(post_m1.send.ctx, post_m1.send.chunk[PAIR_W-1:0]);
  assign set_received_m1 = accept_m1 || claim_m1;
  assign received_slot_m1 = claim_m1 ? recv_slot_m1 : slot_m1;
  assign recv_set_hot = set_recv_valid_m1 ? (slot_vec_t'(1) << recv_slot_m1) : '0;
  assign received_set_hot = set_received_m1 ? (slot_vec_t'(1) << received_slot_m1) : '0;
  assign send_set_hot = set_send_valid_m1 ? (slot_vec_t'(1) << send_slot_m1) : '0;

  // Early-send bits. An early post sets its slot's bit with bit 5 of its chunk, and any other
  // post clears it when it names the slot's next chunk. A trailing recursive-doubling chunk is
  // such a next chunk too, since it starts 32 after the chunk that last had the slot.
  assign post_chunk_m1 = post_m1.recv.valid ? post_m1.recv.chunk : post_m1.send.chunk;
  assign early_post_hot = ((op_m1 == OP_POST) && !killed_m1) ? (slot_vec_t'(1) << slot_of(
      post_ctx_m1, post_chunk_m1[PAIR_W-1:0]
  )) : '0;
  assign early_set_hot = early_post_m1 ? early_post_hot : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q <= '0;
      early_tag_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N_SLOTS; i++) begin
        if (early_clear_mask[i]) begin
          early_q[i] <= 1'b0;
        end else if (early_set_hot[i]) begin
          early_q[i] <= 1'b1;
          early_tag_q[i] <= post_chunk_m1[PAIR_W];
        end else if (early_post_hot[i] && (early_tag_q[i] != post_chunk_m1[PAIR_W])) begin
          early_q[i] <= 1'b0;
        end
      end
    end
  end

  // A context's valid bits go at its kill and at the next admission into its slot. A collective
  // that ends normally leaves them set, and a later one may have the same key.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recv_valid_q <= '0;
      received_q <= '0;
      send_valid_q <= '0;
      answers_decided_q <= '0;
    end else begin
      recv_valid_q <= (recv_valid_q | recv_set_hot) & ~kill_mask & ~admit_mask;
      received_q   <= (received_q & ~recv_set_hot) | received_set_hot;
      send_valid_q <= (send_valid_q | send_set_hot) & ~kill_mask & ~admit_mask;
      if (answer_m1) begin
        answers_decided_q <= answers_decided_q + 1'b1;
      end
    end
  end

  // pair events, none for an early send
  assign init_valid = (op_m1 == OP_POST) && !killed_m1 && !early_post_m1;
  assign init_ctx = post_ctx_m1;
  assign init_pair = post_m1.recv.valid ? post_m1.recv.pair : post_m1.send.pair;
  assign init_recv = post_m1.recv.valid;
  assign init_send = post_m1.send.valid;
  assign init_early = post_early_m1;

  assign owe_valid = (op_m1 == OP_ARRIVE) && !killed_m1 && (rx_hdr_m1.rx_class == RXC_RETRY) &&
      retry_ok_m1;
  assign owe_ctx = rx_hdr_m1.ctx;
  assign owe_pair = send_entry_m1.pair;

  // a header-only receive is done at its match
  always_comb begin
    match_done_valid = accept_m1 && !rx_payload_m1;
    match_done.ctx   = recv_entry_m1.ctx;
    match_done.pair  = recv_entry_m1.pair;
    if (claim_m1 && !claim_mismatch_m1 && pool_hit_bytes_m1 == '0) begin
      match_done_valid = 1'b1;
      match_done.ctx   = post_m1.recv.ctx;
      match_done.pair  = post_m1.recv.pair;
    end
  end

  // sends released at commit, and resends
  assign send_push_m1 = ((op_m1 == OP_POST && post_m1.send.valid) || op_m1 == OP_RESEND) &&
      !killed_m1;

  // The stamp counts abort answers along with retries, because the packet builder counts every
  // packet of this pipeline's answer queue.
  always_comb begin
    send_push_beat_m1 = post_m1.send;
    send_push_beat_m1.stamp = answers_decided_q;
    send_push_beat_next = send_m1_next;
    send_push_beat_next.stamp = answers_decided_q + STAMP_W'(answer_m1);
  end

  // an early send and its resends belong to no pair
  assign pairless_valid = send_push_m1 && post_m1.send.early;
  assign pairless_ctx = post_m1.send.ctx;
  assign pairless_pair = post_m1.send.pair;

  // received retries wait out the holdoff
  assign holdoff_push_m1 = (op_m1 == OP_ARRIVE) && !killed_m1 &&
      (rx_hdr_m1.rx_class == RXC_RETRY) && (retry_ok_m1 || refetch_m1);

  always_comb begin
    holdoff_send_m1 = send_entry_m1;
    holdoff_send_m1.resend = 1'b1;
    if (refetch_m1) begin
      holdoff_send_m1 = refetch_send_m1;
    end
  end

  assign holdoff_host_m1 = host_path(holdoff_send_m1.src, holdoff_send_m1.bytes);
  assign holdoff_fill = ($bits(
      holdoff_fill
  ))'(holdoff_host_fill) + ($bits(
      holdoff_fill
  ))'(holdoff_local_fill);

  erm_uxp_retry #(
      .DEPTH(HOLDOFF_DEPTH)
  ) u_holdoff_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .retry_holdoff(retry_holdoff),
      .push_valid   (holdoff_push_m1 && holdoff_host_m1),
      .push_send    (holdoff_send_m1),
      .push_room    (holdoff_host_room),
      .fill         (holdoff_host_fill),
      .due_valid    (holdoff_host_due),
      .due_send     (holdoff_host_send),
      .due_dead     (holdoff_host_dead),
      .due_pop      ((op_m0 == OP_RESEND) && resend_host_m0),
      .ctx_killing  (ctx_killing),
      .ctx_keys     (ctx_keys)
  );

  erm_uxp_retry #(
      .DEPTH(HOLDOFF_DEPTH)
  ) u_holdoff_local (
      .clk          (clk),
      .rst_n        (rst_n),
      .retry_holdoff(retry_holdoff),
      .push_valid   (holdoff_push_m1 && !holdoff_host_m1),
      .push_send    (holdoff_send_m1),
      .push_room    (holdoff_local_room),
      .fill         (holdoff_local_fill),
      .due_valid    (holdoff_local_due),
      .due_send     (holdoff_local_send),
      .due_dead     (holdoff_local_dead),
      .due_pop      ((op_m0 == OP_RESEND) && !resend_host_m0),
      .ctx_killing  (ctx_killing),
      .ctx_keys     (ctx_keys)
  );

  // counter events, up to two a cycle in, one a cycle out
  always_comb begin
    cnt_first_m1 = '0;
    cnt_second_m1 = '0;
    cnt_first_m1.comm = rx_hdr_m1.hdr.comm;
    cnt_second_m1.comm = rx_hdr_m1.hdr.comm;
    if (duplicate_m1) begin
      cnt_first_m1.valid = 1'b1;
      cnt_first_m1.idx   = CNT_DUPLICATE;
    end else if (admit_m1) begin
      cnt_first_m1.valid = 1'b1;
      cnt_first_m1.idx   = CNT_POOL_ADMIT;
    end else if (refuse_m1) begin
      // The receive parser counts a packet for an invalid communicator in the global
      // INVALID_COMM, and the communicator's own counters stay as they are.
      cnt_first_m1.valid = (rx_hdr_m1.rx_class != RXC_NACK_ONLY);
      cnt_first_m1.idx = CNT_RETRY_SENT;
      cnt_second_m1.valid = pool_full_m1;
      cnt_second_m1.idx = CNT_POOL_FULL;
    end else if (op_m1 == OP_ARRIVE && rx_hdr_m1.rx_class == RXC_RETRY) begin
      // A retry counts RETRY_RCVD while its context is there, aborting or not.
      cnt_first_m1.valid = 1'b1;
      cnt_first_m1.idx = !ctx_gone_m1 ? CNT_RETRY_RCVD :
          rx_hdr_m1.comm_valid ? CNT_STALE_DROP : CNT_INVALID_COMM;
    end else if (gone_data_m1) begin
      cnt_first_m1.valid = 1'b1;
      cnt_first_m1.idx = !rx_hdr_m1.comm_valid ? CNT_INVALID_COMM :
          rx_hdr_m1.gen_active ? CNT_SEQ_DROP : CNT_STALE_DROP;
    end
  end

  assign cnt_pushes = 2'(cnt_first_m1.valid) + 2'(cnt_second_m1.valid);

  always_ff @(posedge clk) begin
    if (cnt_first_m1.valid) begin
      cnt_queue_q[cnt_write_q] <= cnt_first_m1;
    end
    if (cnt_second_m1.valid) begin
      cnt_queue_q[cnt_write_q+CNT_PTR_W'(cnt_first_m1.valid)] <= cnt_second_m1;
    end
  end

  // Queued events and stale drops take turns on the output when both wait.
  assign stale_ready = stale_valid && ((cnt_fill_q == '0) || stale_turn_q);
  assign cnt_pop = (cnt_fill_q != '0) && !stale_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_write_q <= '0;
      cnt_read_q <= '0;
      cnt_fill_q <= '0;
      cnt_evt <= '0;
      stale_turn_q <= 1'b0;
    end else begin
      cnt_write_q <= cnt_write_q + CNT_PTR_W'(cnt_pushes);
      cnt_evt <= '0;
      if (cnt_pop) begin
        cnt_evt <= cnt_queue_q[cnt_read_q];
        cnt_read_q <= cnt_read_q + 1'b1;
      end else if (stale_ready) begin
        cnt_evt <= '{valid: 1'b1, comm: stale_comm, idx: CNT_STALE_DROP};
      end
      if (cnt_pop || stale_ready) begin
        stale_turn_q <= cnt_pop;
      end
      cnt_fill_q <= cnt_fill_q + (CNT_PTR_W + 1)'(cnt_pushes) - (CNT_PTR_W + 1)'(cnt_pop);
    end
  end

  // release paths
  erm_uxp_release #(
      .HOST_DEPTH  (HOST_SEND_DEPTH),
      .LOCAL_DEPTH (LOCAL_SEND_DEPTH),
      .RESEND_DEPTH(HOLDOFF_DEPTH)
  ) u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (send_push_m1),
      .push_send       (send_push_beat_m1),
      .push_send_next  (send_push_beat_next),
      .host_fill       (host_fill),
      .local_fill      (local_fill),
      .pending_host    (host_maybe_m1),
      .host_resends    (holdoff_host_fill),
      .early_room      (early_room),
      .ctx_writing     (ctx_writing),
      .host_send_valid (host_send_valid),
      .host_send_ready (host_send_ready),
      .host_send       (host_send),
      .local_send_valid(local_send_valid),
      .local_send_ready(local_send_ready),
      .local_send      (local_send),
      .local_ahead     (local_ahead),
      .host_start      (host_start),
      .ctx_queued      (ctx_queued)
  );

  // Answers wait in a queue whose head is a register of its own, loaded with the head that the
  // queue will have, so the port is driven from flops.
  assign answer_m1 = refuse_m1 || late_abort_m1 || late_nack_m1;
  assign ctl_push_ready = (ctl_fill != CTL_CNT_W'(CTL_DEPTH));
  assign ctl_push = answer_m1 && ctl_push_ready;
  assign ctl_valid = (ctl_fill != '0);
  assign ctl_pop = ctl_valid && ctl_ready;
  assign ctl = ctl_head_q;
  assign ctl_read_next = ctl_read_q + CTL_PTR_W'(ctl_pop);

  always_ff @(posedge clk) begin
    if (ctl_push) begin
      ctl_q[ctl_write_q] <= answer_pkt_m1;
    end
    ctl_head_q <= (ctl_fill == CTL_CNT_W'(ctl_pop)) ? answer_pkt_m1 : ctl_q[ctl_read_next];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_write_q <= '0;
      ctl_read_q  <= '0;
      ctl_fill    <= '0;
    end else begin
      if (ctl_push) begin
        ctl_write_q <= ctl_write_q + 1'b1;
      end
      ctl_read_q <= ctl_read_next;
      ctl_fill   <= ctl_fill + CTL_CNT_W'(ctl_push) - CTL_CNT_W'(ctl_pop);
    end
  end

  // Room for every push is reserved in stage 0, so the push-side readies are never low. The
  // total of the holdoff queues is for the testbenches' probes.
  assign unused_match = ^{
    ctl_push_ready,
    holdoff_host_room,
    holdoff_local_room,
    holdoff_fill,
    snap_m1.ctx,
    snap_m1.early_sends
  };

endmodule
