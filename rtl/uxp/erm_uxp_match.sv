// Match pipeline. Every decision on a (context, pair) is taken here, one
// operation a cycle: arrival headers, posts, resends after a retry and drain
// beats of killed contexts. Stage 0 picks the operation and reads the tables,
// stage 1 decides and writes, and payload beats behind a decided header are
// steered to the combine path or dropped.
//
// Ordering of an arrival and a post of the same key. A post writes its table
// entry at stage 0 and sets the slot valid at stage 1. An arrival that enters
// stage 0 while the post is in stage 1 reads the entry the post wrote a cycle
// earlier and takes the valid bit forwarded from stage 1, so it sees the post.
// An arrival that is one cycle ahead decides its retry before the post reaches
// stage 1, and the post's send is stamped with that retry already counted.
module erm_uxp_match
  import erm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] retry_holdoff,

    // received packets
    input  logic         rx_valid,
    output logic         rx_ready,
    input  erm_rx_beat_t rx_beat,

    // posts
    input  logic      post_valid,
    output logic      post_ready,
    input  erm_post_t post,

    // kill state: contexts being killed, this cycle's kill included
    input  logic    [N_CTX-1:0] ctx_killing,
    input  logic                kill_valid,
    input  ctx_id_t             kill_ctx,
    input  logic    [N_CTX-1:0] drain_request,
    output logic                drain_sent_valid,
    output ctx_id_t             drain_sent_ctx,

    // pair state
    input  logic          [N_CTX*N_PAIRS-1:0] pair_active,
    output logic                              init_valid,
    output ctx_id_t                           init_ctx,
    output pair_id_t                          init_pair,
    output logic                              init_recv,
    output logic                              init_send,
    output logic                              owe_valid,
    output ctx_id_t                           owe_ctx,
    output pair_id_t                          owe_pair,
    output logic                              match_done_valid,
    output erm_dma_done_t                     match_done,
    output logic                              release_valid,
    output ctx_id_t                           release_ctx,
    output logic          [        N_CTX-1:0] ctx_resend_waiting,

    // aborts found here
    output logic    mismatch_valid,
    output ctx_id_t mismatch_ctx,
    output logic    truncated_valid,
    output ctx_id_t truncated_ctx,

    // combine path
    output logic          cmb_valid,
    input  logic          cmb_ready,
    output erm_cmb_beat_t cmb_beat,

    // packets
    output logic         send_valid,
    input  logic         send_ready,
    output erm_send_t    send,
    output logic         ctl_valid,
    input  logic         ctl_ready,
    output erm_ctl_pkt_t ctl,

    output erm_cnt_evt_t cnt_evt
);

  localparam int unsigned N_SLOTS = N_CTX * N_PAIRS;
  localparam int unsigned SLOT_W = CTX_W + PAIR_W;
  localparam int unsigned CMB_DEPTH = 2;
  localparam int unsigned SEND_DEPTH = 4;
  localparam int unsigned CTL_DEPTH = 4;
  localparam int unsigned HOLDOFF_DEPTH = 8;
  localparam int unsigned STAMP_W = 16;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [N_SLOTS-1:0] slot_vec_t;

  typedef enum logic [2:0] {
    OP_NONE,
    OP_ARRIVE,
    OP_POST,
    OP_RESEND,
    OP_DRAIN
  } match_op_e;

  typedef enum logic [1:0] {
    STEER_IDLE,
    STEER_COMBINE,
    STEER_DISCARD
  } steer_e;

  // stage 0
  logic arrive_request;
  logic post_request;
  logic resend_request;
  logic drain_request_any;
  ctx_id_t drain_pick;
  logic arrive_ok;
  logic post_ok;
  logic resend_ok;
  logic drain_ok;
  logic prefer_post_q;
  match_op_e op_m0;
  slot_t rx_slot;
  slot_t post_recv_slot;
  slot_t post_send_slot;
  logic recv_valid_m0;
  logic received_m0;
  logic send_valid_m0;

  // stage 1
  match_op_e op_m1;
  erm_rx_hdr_t rx_hdr_m1;
  logic rx_payload_m1;
  erm_post_t post_m1;
  slot_t slot_m1;
  ctx_id_t drain_ctx_m1;
  logic recv_valid_m1;
  logic received_m1;
  logic send_valid_m1;
  erm_recv_t recv_entry_m1;
  erm_send_t send_entry_m1;
  ctx_id_t post_ctx_m1;
  logic killed_m1;
  logic slot_hit_m1;
  logic older_m1;
  logic mismatch_m1;
  logic accept_m1;
  logic duplicate_m1;
  logic refuse_m1;
  logic retry_ok_m1;
  logic set_received_m1;
  logic set_recv_valid_m1;
  slot_t recv_slot_m1;
  logic set_send_valid_m1;
  slot_t send_slot_m1;
  erm_ctl_pkt_t retry_pkt_m1;
  erm_send_t send_push_beat_m1;
  logic send_push_m1;
  logic ctl_push_m1;
  logic cmb_push_m1;
  erm_cmb_beat_t cmb_beat_m1;
  logic holdoff_push_m1;
  erm_send_t holdoff_send_m1;
  steer_e steer_next_m1;
  erm_cnt_evt_t cnt_m1;

  // tables
  slot_vec_t recv_valid_q;
  slot_vec_t received_q;
  slot_vec_t send_valid_q;
  slot_vec_t kill_mask;
  rank_t [N_CTX-1:0] own_rank_q;
  logic [N_CTX-1:0] own_rank_known_q;
  logic [STAMP_W-1:0] retries_decided_q;
  slot_vec_t recv_set_hot;
  slot_vec_t received_set_hot;
  slot_vec_t send_set_hot;

  // steering
  steer_e steer_q;
  erm_recv_t steer_recv_q;
  logic [CHUNK_LINES_W-1:0] steer_beat_q;
  logic steer_pop;
  logic steer_push;
  logic steer_killed;
  erm_cmb_beat_t steer_cmb_beat;

  // output queues
  logic cmb_push;
  erm_cmb_beat_t cmb_push_beat;
  logic cmb_push_ready;
  logic [$clog2(CMB_DEPTH+1)-1:0] cmb_fill;
  logic send_push_ready;
  logic [$clog2(SEND_DEPTH+1)-1:0] send_fill;
  logic ctl_push_ready;
  logic [$clog2(CTL_DEPTH+1)-1:0] ctl_fill;
  logic holdoff_room;
  logic [$clog2(HOLDOFF_DEPTH+1)-1:0] holdoff_fill;
  logic holdoff_due;
  erm_send_t holdoff_send;
  logic unused_match;

  function automatic slot_t slot_of(ctx_id_t ctx, logic [PAIR_W-1:0] chunk_low);
    return {ctx, chunk_low};
  endfunction

  // operation requests and room for what stage 1 may push
  // Room is counted against what the operation now in stage 1 might push, not
  // what it will, to keep its decision off the stage 0 timing path.
  assign arrive_request = rx_valid && rx_beat.first;
  assign post_request = post_valid;
  assign resend_request = holdoff_due;
  assign drain_request_any = (drain_request != '0);

  assign arrive_ok = arrive_request &&
      (32'(ctl_fill) + 32'(op_m1 == OP_ARRIVE) < CTL_DEPTH) &&
      (32'(cmb_fill) + 32'(op_m1 == OP_ARRIVE || op_m1 == OP_DRAIN) < CMB_DEPTH) &&
      (32'(holdoff_fill) + 32'(op_m1 == OP_ARRIVE) < HOLDOFF_DEPTH);
  assign post_ok = post_request &&
      (32'(send_fill) + 32'(op_m1 == OP_POST || op_m1 == OP_RESEND) < SEND_DEPTH);
  assign resend_ok = resend_request &&
      (32'(send_fill) + 32'(op_m1 == OP_POST || op_m1 == OP_RESEND) < SEND_DEPTH);
  assign drain_ok = drain_request_any && (steer_q == STEER_IDLE) && (op_m1 != OP_ARRIVE) &&
      (32'(cmb_fill) + 32'(op_m1 == OP_DRAIN) < CMB_DEPTH);

  always_comb begin
    drain_pick = '0;
    for (int i = N_CTX - 1; i >= 0; i--) begin
      if (drain_request[i]) begin
        drain_pick = ctx_id_t'(i);
      end
    end
  end

  always_comb begin
    op_m0 = OP_NONE;
    if (drain_ok) begin
      op_m0 = OP_DRAIN;
    end else if (resend_ok) begin
      op_m0 = OP_RESEND;
    end else if (arrive_ok && (!post_ok || !prefer_post_q)) begin
      op_m0 = OP_ARRIVE;
    end else if (post_ok) begin
      op_m0 = OP_POST;
    end
  end

  assign post_ready = (op_m0 == OP_POST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_post_q <= 1'b0;
    end else if (op_m0 == OP_ARRIVE || op_m0 == OP_POST) begin
      prefer_post_q <= (op_m0 == OP_ARRIVE);
    end
  end

  // stage 0 reads, with the stage 1 write forwarded
  assign rx_slot = slot_of(rx_beat.hdr.ctx, rx_beat.hdr.hdr.chunk[PAIR_W-1:0]);
  assign post_recv_slot = slot_of(post.recv.ctx, post.recv.chunk[PAIR_W-1:0]);
  assign post_send_slot = slot_of(post.send.ctx, post.send.chunk[PAIR_W-1:0]);
  assign kill_mask = kill_valid ? (slot_vec_t'({N_PAIRS{1'b1}}) << {kill_ctx, pair_id_t'(0)}) : '0;

  always_comb begin
    recv_valid_m0 = recv_valid_q[rx_slot];
    received_m0   = received_q[rx_slot];
    send_valid_m0 = send_valid_q[rx_slot];
    if (set_recv_valid_m1 && recv_slot_m1 == rx_slot) begin
      recv_valid_m0 = 1'b1;
      received_m0   = 1'b0;
    end
    if (set_received_m1 && slot_m1 == rx_slot) begin
      received_m0 = 1'b1;
    end
    if (set_send_valid_m1 && send_slot_m1 == rx_slot) begin
      send_valid_m0 = 1'b1;
    end
    if (kill_mask[rx_slot]) begin
      recv_valid_m0 = 1'b0;
      send_valid_m0 = 1'b0;
    end
  end

  erm_ram_1r1w #(
      .WIDTH($bits(erm_recv_t)),
      .DEPTH(N_SLOTS)
  ) u_recv_table (
      .clk    (clk),
      .wr_en  (op_m0 == OP_POST && post.recv.valid),
      .wr_addr(post_recv_slot),
      .wr_data(post.recv),
      .rd_en  (op_m0 == OP_ARRIVE),
      .rd_addr(rx_slot),
      .rd_data(recv_entry_m1)
  );

  erm_ram_1r1w #(
      .WIDTH($bits(erm_send_t)),
      .DEPTH(N_SLOTS)
  ) u_send_table (
      .clk    (clk),
      .wr_en  (op_m0 == OP_POST && post.send.valid),
      .wr_addr(post_send_slot),
      .wr_data(post.send),
      .rd_en  (op_m0 == OP_ARRIVE),
      .rd_addr(rx_slot),
      .rd_data(send_entry_m1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_m1 <= OP_NONE;
    end else begin
      op_m1 <= op_m0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_m0 != OP_NONE) begin
      rx_hdr_m1 <= rx_beat.hdr;
      rx_payload_m1 <= !rx_beat.last;
      post_m1 <= post;
      slot_m1 <= rx_slot;
      drain_ctx_m1 <= drain_pick;
      recv_valid_m1 <= recv_valid_m0;
      received_m1 <= received_m0;
      send_valid_m1 <= send_valid_m0;
    end
    if (op_m0 == OP_RESEND) begin
      post_m1.send <= holdoff_send;
    end
  end

  // stage 1 decision
  assign post_ctx_m1 = post_m1.recv.valid ? post_m1.recv.ctx : post_m1.send.ctx;

  always_comb begin
    case (op_m1)
      OP_ARRIVE: killed_m1 = rx_hdr_m1.ctx_hit && ctx_killing[rx_hdr_m1.ctx];
      OP_POST:   killed_m1 = ctx_killing[post_ctx_m1];
      OP_RESEND: killed_m1 = ctx_killing[post_m1.send.ctx];
      default:   killed_m1 = 1'b0;
    endcase
  end

  assign slot_hit_m1 = recv_valid_m1 && (recv_entry_m1.step == rx_hdr_m1.hdr.step) &&
      (recv_entry_m1.chunk == rx_hdr_m1.hdr.chunk);
  assign older_m1 = recv_valid_m1 && (recv_entry_m1.chunk == rx_hdr_m1.hdr.chunk) &&
      (rx_hdr_m1.hdr.step < recv_entry_m1.step);
  assign mismatch_m1 = (recv_entry_m1.dtype != rx_hdr_m1.hdr.dtype) ||
      (recv_entry_m1.op != rx_hdr_m1.hdr.op) ||
      (32'(recv_entry_m1.bytes) != rx_hdr_m1.hdr.payload_bytes);
  assign retry_ok_m1 = send_valid_m1 && (send_entry_m1.step == rx_hdr_m1.hdr.step) &&
      (send_entry_m1.chunk == rx_hdr_m1.hdr.chunk) &&
      pair_active[{rx_hdr_m1.ctx, send_entry_m1.pair}];

  always_comb begin
    accept_m1 = 1'b0;
    duplicate_m1 = 1'b0;
    refuse_m1 = 1'b0;
    mismatch_valid = 1'b0;
    if (op_m1 == OP_ARRIVE && !killed_m1) begin
      case (rx_hdr_m1.rx_class)
        RXC_CTX_DATA: begin
          if (slot_hit_m1 && !received_m1 && mismatch_m1) begin
            mismatch_valid = 1'b1;
          end else if (slot_hit_m1 && !received_m1) begin
            accept_m1 = 1'b1;
          end else if (slot_hit_m1 || older_m1) begin
            duplicate_m1 = 1'b1;
          end else begin
            refuse_m1 = 1'b1;
          end
        end
        RXC_UNEXPECTED, RXC_NACK_ONLY: refuse_m1 = 1'b1;
        default: ;
      endcase
    end
  end

  assign mismatch_ctx = rx_hdr_m1.ctx;

  // retry for a refused arrival
  // The context's posts give the own rank. Before its first post the rank of
  // the active communicator entry is used, and 0 for an invalid communicator.
  always_comb begin
    retry_pkt_m1 = '0;
    retry_pkt_m1.handle = rx_hdr_m1.handle;
    retry_pkt_m1.hdr = rx_hdr_m1.hdr;
    retry_pkt_m1.hdr.pkt_type = PKT_RETRY;
    retry_pkt_m1.hdr.flags = '0;
    retry_pkt_m1.hdr.reason = '0;
    retry_pkt_m1.hdr.payload_bytes = '0;
    retry_pkt_m1.hdr.src_rank = rx_hdr_m1.own_rank;
    if (rx_hdr_m1.ctx_hit && own_rank_known_q[rx_hdr_m1.ctx]) begin
      retry_pkt_m1.hdr.src_rank = own_rank_q[rx_hdr_m1.ctx];
    end
  end

  assign ctl_push_m1 = refuse_m1;

  // table writes
  assign set_received_m1 = accept_m1;
  assign set_recv_valid_m1 = (op_m1 == OP_POST) && !killed_m1 && post_m1.recv.valid;
  assign recv_slot_m1 = slot_of(post_m1.recv.ctx, post_m1.recv.chunk[PAIR_W-1:0]);
  assign set_send_valid_m1 = (op_m1 == OP_POST) && !killed_m1 && post_m1.send.valid;
  assign send_slot_m1 = slot_of(post_m1.send.ctx, post_m1.send.chunk[PAIR_W-1:0]);
  assign recv_set_hot = set_recv_valid_m1 ? (slot_vec_t'(1) << recv_slot_m1) : '0;
  assign received_set_hot = set_received_m1 ? (slot_vec_t'(1) << slot_m1) : '0;
  assign send_set_hot = set_send_valid_m1 ? (slot_vec_t'(1) << send_slot_m1) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recv_valid_q <= '0;
      received_q <= '0;
      send_valid_q <= '0;
      own_rank_known_q <= '0;
      retries_decided_q <= '0;
    end else begin
      recv_valid_q <= (recv_valid_q | recv_set_hot) & ~kill_mask;
      received_q   <= (received_q & ~recv_set_hot) | received_set_hot;
      send_valid_q <= (send_valid_q | send_set_hot) & ~kill_mask;
      if (kill_valid) begin
        own_rank_known_q[kill_ctx] <= 1'b0;
      end
      if (op_m1 == OP_POST && !killed_m1 && post_m1.send.valid) begin
        own_rank_known_q[post_ctx_m1] <= 1'b1;
      end
      if (refuse_m1) begin
        retries_decided_q <= retries_decided_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_m1 == OP_POST && !killed_m1 && post_m1.send.valid) begin
      own_rank_q[post_ctx_m1] <= post_m1.send.src_rank;
    end
  end

  // pair events
  assign init_valid = (op_m1 == OP_POST) && !killed_m1;
  assign init_ctx = post_ctx_m1;
  assign init_pair = post_m1.recv.valid ? post_m1.recv.pair : post_m1.send.pair;
  assign init_recv = post_m1.recv.valid;
  assign init_send = post_m1.send.valid;

  assign owe_valid = (op_m1 == OP_ARRIVE) && !killed_m1 && (rx_hdr_m1.rx_class == RXC_RETRY) &&
      retry_ok_m1;
  assign owe_ctx = rx_hdr_m1.ctx;
  assign owe_pair = send_entry_m1.pair;

  assign match_done_valid = accept_m1 && !rx_payload_m1;
  assign match_done.ctx = recv_entry_m1.ctx;
  assign match_done.pair = recv_entry_m1.pair;

  // sends released at commit, and resends
  assign send_push_m1 = ((op_m1 == OP_POST && post_m1.send.valid) || op_m1 == OP_RESEND) &&
      !killed_m1;

  always_comb begin
    send_push_beat_m1 = post_m1.send;
    send_push_beat_m1.stamp = retries_decided_q;
  end

  assign release_valid = send_push_m1;
  assign release_ctx = post_m1.send.ctx;

  // received retries wait out the holdoff
  assign holdoff_push_m1 = owe_valid;

  always_comb begin
    holdoff_send_m1 = send_entry_m1;
    holdoff_send_m1.resend = 1'b1;
  end

  erm_uxp_retry #(
      .DEPTH(HOLDOFF_DEPTH)
  ) u_holdoff (
      .clk          (clk),
      .rst_n        (rst_n),
      .retry_holdoff(retry_holdoff),
      .push_valid   (holdoff_push_m1),
      .push_send    (holdoff_send_m1),
      .push_room    (holdoff_room),
      .fill         (holdoff_fill),
      .due_valid    (holdoff_due),
      .due_send     (holdoff_send),
      .due_pop      (op_m0 == OP_RESEND),
      .ctx_waiting  (ctx_resend_waiting)
  );

  // announce and drain beats
  always_comb begin
    cmb_push_m1 = 1'b0;
    cmb_beat_m1 = '0;
    if (accept_m1 && rx_payload_m1) begin
      cmb_push_m1 = 1'b1;
      cmb_beat_m1.recv = recv_entry_m1;
      cmb_beat_m1.announce = 1'b1;
    end else if (op_m1 == OP_DRAIN) begin
      cmb_push_m1 = 1'b1;
      cmb_beat_m1.recv.ctx = drain_ctx_m1;
      cmb_beat_m1.drain = 1'b1;
    end
  end

  assign drain_sent_valid = (op_m1 == OP_DRAIN);
  assign drain_sent_ctx   = drain_ctx_m1;

  // counter events
  always_comb begin
    cnt_m1 = '0;
    cnt_m1.comm = rx_hdr_m1.hdr.comm;
    if (duplicate_m1) begin
      cnt_m1.valid = 1'b1;
      cnt_m1.idx   = CNT_DUPLICATE;
    end else if (refuse_m1) begin
      cnt_m1.valid = 1'b1;
      cnt_m1.idx   = CNT_RETRY_SENT;
    end else if (op_m1 == OP_ARRIVE && !killed_m1 && rx_hdr_m1.rx_class == RXC_RETRY) begin
      cnt_m1.valid = 1'b1;
      cnt_m1.idx   = CNT_RETRY_RCVD;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_evt <= '0;
    end else begin
      cnt_evt <= cnt_m1;
    end
  end

  // payload steering
  always_comb begin
    steer_next_m1 = STEER_IDLE;
    if (op_m1 == OP_ARRIVE && rx_payload_m1) begin
      steer_next_m1 = accept_m1 ? STEER_COMBINE : STEER_DISCARD;
    end
  end

  assign steer_killed = ctx_killing[steer_recv_q.ctx];
  assign steer_pop = rx_valid && !rx_beat.first &&
      ((steer_q == STEER_DISCARD) || (steer_q == STEER_COMBINE && cmb_push_ready));
  assign steer_push = steer_pop && (steer_q == STEER_COMBINE) && !steer_killed &&
      (rx_beat.keep != '0);
  assign truncated_valid = steer_pop && (steer_q == STEER_COMBINE) && !steer_killed &&
      (rx_beat.keep == '0);
  assign truncated_ctx = steer_recv_q.ctx;
  assign rx_ready = (op_m0 == OP_ARRIVE) || steer_pop;

  always_comb begin
    steer_cmb_beat = '0;
    steer_cmb_beat.recv = steer_recv_q;
    steer_cmb_beat.beat = steer_beat_q;
    steer_cmb_beat.last = rx_beat.last;
    steer_cmb_beat.keep = rx_beat.keep;
    steer_cmb_beat.data = rx_beat.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steer_q <= STEER_IDLE;
      steer_beat_q <= '0;
    end else begin
      if (op_m1 == OP_ARRIVE) begin
        steer_q <= steer_next_m1;
        steer_beat_q <= '0;
      end else if (steer_pop) begin
        steer_beat_q <= steer_beat_q + 1'b1;
        if (rx_beat.last) begin
          steer_q <= STEER_IDLE;
        end else if (steer_killed || rx_beat.keep == '0) begin
          steer_q <= STEER_DISCARD;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_m1 == OP_ARRIVE) begin
      steer_recv_q <= recv_entry_m1;
    end
  end

  // output queues
  // Stage 1 and the steering never push in the same cycle: an arrival starts
  // only behind the previous packet's last beat, and a drain only when the
  // steering is idle and no arrival is in stage 1.
  assign cmb_push = cmb_push_m1 || steer_push;
  assign cmb_push_beat = cmb_push_m1 ? cmb_beat_m1 : steer_cmb_beat;

  erm_fifo #(
      .data_t(erm_cmb_beat_t),
      .DEPTH (CMB_DEPTH)
  ) u_cmb_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmb_push),
      .push_ready(cmb_push_ready),
      .push_data (cmb_push_beat),
      .pop_valid (cmb_valid),
      .pop_ready (cmb_ready),
      .pop_data  (cmb_beat),
      .fill_count(cmb_fill)
  );

  erm_fifo #(
      .data_t(erm_send_t),
      .DEPTH (SEND_DEPTH)
  ) u_send_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(send_push_m1),
      .push_ready(send_push_ready),
      .push_data (send_push_beat_m1),
      .pop_valid (send_valid),
      .pop_ready (send_ready),
      .pop_data  (send),
      .fill_count(send_fill)
  );

  erm_fifo #(
      .data_t(erm_ctl_pkt_t),
      .DEPTH (CTL_DEPTH)
  ) u_ctl_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ctl_push_m1),
      .push_ready(ctl_push_ready),
      .push_data (retry_pkt_m1),
      .pop_valid (ctl_valid),
      .pop_ready (ctl_ready),
      .pop_data  (ctl),
      .fill_count(ctl_fill)
  );

  // Room for every push is reserved in stage 0, so the push-side readies are
  // never low. The quota in a received header is left for the pool.
  assign unused_match = ^{send_push_ready, ctl_push_ready, holdoff_room, rx_hdr_m1.quota_blocks};

endmodule
