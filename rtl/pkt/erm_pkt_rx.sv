// Receive parser. Beats are registered, the header is checked and its
// communicator and live-context lookups start in the first stage, and the
// second stage classifies the packet and pushes its beats, abort answers and
// counter events. The front never stalls, so tready is taken away early enough
// that every beat inside it still finds room in the output queues.
module erm_pkt_rx
  import erm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input erm_ctl_t regs_all_ctl,
    input logic     all_rx_init_done,

    // receive stream
    input  line_t   s_axis_rx_tdata,
    input  keep_t   s_axis_rx_tkeep,
    input  logic    s_axis_rx_tlast,
    input  handle_t s_axis_rx_tuser,
    input  logic    s_axis_rx_tvalid,
    output logic    s_axis_rx_tready,

    // communicator state, answer one cycle after the request
    output logic         rx_comm_rd_valid,
    output comm_id_t     rx_comm_rd_comm,
    input  erm_comm_rx_t comm_rx_rsp,

    // live contexts
    input erm_ctx_key_t [N_CTX-1:0] seq_rx_ctx_keys,

    // classified packets to the match pipeline
    output logic         rx_uxp_beat_valid,
    input  logic         uxp_rx_beat_ready,
    output erm_rx_beat_t rx_uxp_beat,

    // abort answers and received aborts
    output logic            rx_tx_ctl_valid,
    input  logic            tx_rx_ctl_ready,
    output erm_ctl_pkt_t    rx_tx_ctl,
    output erm_peer_abort_t rx_seq_abort,

    output erm_cnt_evt_t rx_cnt_evt,
    input  logic         cnt_rx_hold
);

  localparam int unsigned BEAT_DEPTH = 4;
  localparam int unsigned CTL_DEPTH = 4;
  localparam int unsigned BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned CTL_CNT_W = $clog2(CTL_DEPTH + 1);

  // queued beat without its line, which sits in a queue of its own
  typedef struct packed {
    logic        first;
    logic        last;
    erm_rx_hdr_t hdr;
    keep_t       keep;
  } rx_side_t;

  logic rx_enable_q;
  logic rx_fire;

  logic valid_q1;
  logic last_q1;
  keep_t keep_q1;
  line_t data_q1;
  handle_t user_q1;
  erm_hdr_t hdr_q1;
  logic first_q1;
  logic hdr_malformed_q1;
  logic payload_pass_q1;
  logic payload_malformed_q1;
  logic [N_CTX-1:0] ctx_match_q1;

  logic valid_q2;
  logic first_q2;
  logic last_q2;
  keep_t keep_q2;
  line_t data_q2;
  handle_t user_q2;
  logic hdr_malformed_q2;
  logic payload_pass_q2;
  logic payload_malformed_q2;
  logic [N_CTX-1:0] ctx_match_q2;
  erm_hdr_t hdr_q2;
  logic payload_forward_q;

  logic ctx_hit;
  ctx_id_t ctx_idx;
  logic gen_active;
  logic gen_future;
  logic seq_fresh;
  seq_t seq_diff;
  logic hdr_forward;
  logic hdr_payload_forward;
  rx_class_e hdr_class;
  logic ctl_push;
  erm_ctl_pkt_t ctl_answer;
  erm_peer_abort_t abort_next;
  erm_cnt_evt_t cnt_next;

  logic beat_push;
  rx_side_t side_push;
  line_t line_push;
  logic side_push_ready;
  logic line_push_ready;
  logic side_pop_valid;
  logic line_pop_valid;
  rx_side_t side_pop;
  line_t line_pop;
  logic [BEAT_CNT_W-1:0] beat_fill;
  logic [BEAT_CNT_W-1:0] line_fill;
  logic ctl_push_ready;
  logic [CTL_CNT_W-1:0] ctl_fill;
  logic [2:0] front_count;
  logic unused_rx;

  // intake
  // Every beat in the two front stages is counted as if it needed a slot in
  // both queues, so a full queue never has to refuse a push.
  assign front_count = 3'(valid_q1) + 3'(valid_q2) + 3'd1;
  assign s_axis_rx_tready = rx_enable_q && !cnt_rx_hold &&
      (3'(beat_fill) + front_count <= 3'(BEAT_DEPTH)) &&
      (3'(ctl_fill) + front_count <= 3'(CTL_DEPTH));
  assign rx_fire = s_axis_rx_tvalid && s_axis_rx_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_enable_q <= 1'b0;
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
    end else begin
      rx_enable_q <= all_rx_init_done;
      valid_q1 <= rx_fire;
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_fire) begin
      last_q1 <= s_axis_rx_tlast;
      keep_q1 <= s_axis_rx_tkeep;
      data_q1 <= s_axis_rx_tdata;
      user_q1 <= s_axis_rx_tuser;
    end
  end

  // stage 1: framing, lookups
  assign hdr_q1 = erm_hdr_t'(data_q1[HDR_W-1:0]);

  erm_pkt_rx_parse u_parse (
      .clk              (clk),
      .rst_n            (rst_n),
      .beat_valid       (valid_q1),
      .beat_last        (last_q1),
      .beat_keep        (keep_q1),
      .beat_type        (hdr_q1.pkt_type),
      .beat_bytes       (hdr_q1.payload_bytes),
      .beat_first       (first_q1),
      .hdr_malformed    (hdr_malformed_q1),
      .payload_pass     (payload_pass_q1),
      .payload_malformed(payload_malformed_q1)
  );

  assign rx_comm_rd_valid = valid_q1 && first_q1;
  assign rx_comm_rd_comm  = hdr_q1.comm;

  always_comb begin
    for (int unsigned i = 0; i < N_CTX; i++) begin
      ctx_match_q1[i] = seq_rx_ctx_keys[i].valid && (seq_rx_ctx_keys[i].comm == hdr_q1.comm) &&
          (seq_rx_ctx_keys[i].gen == hdr_q1.gen) && (seq_rx_ctx_keys[i].seq == hdr_q1.seq);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      first_q2 <= first_q1;
      last_q2 <= last_q1;
      keep_q2 <= keep_q1;
      data_q2 <= data_q1;
      user_q2 <= user_q1;
      hdr_malformed_q2 <= hdr_malformed_q1;
      payload_pass_q2 <= payload_pass_q1;
      payload_malformed_q2 <= payload_malformed_q1;
      ctx_match_q2 <= ctx_match_q1;
    end
  end

  // stage 2: classification
  assign hdr_q2  = erm_hdr_t'(data_q2[HDR_W-1:0]);
  assign ctx_hit = (ctx_match_q2 != '0);

  always_comb begin
    ctx_idx = '0;
    for (int unsigned i = 0; i < N_CTX; i++) begin
      if (ctx_match_q2[i]) begin
        ctx_idx = ctx_idx | CTX_W'(i);
      end
    end
  end

  assign gen_active = (hdr_q2.gen == comm_rx_rsp.gen);
  assign gen_future = gen_ahead(comm_rx_rsp.gen, hdr_q2.gen);
  assign seq_diff   = hdr_q2.seq - comm_rx_rsp.next_seq;
  assign seq_fresh  = !seq_diff[SEQ_W-1];

  always_comb begin
    hdr_forward = 1'b0;
    hdr_payload_forward = 1'b0;
    hdr_class = RXC_CTX_DATA;
    ctl_push = 1'b0;
    abort_next = '0;
    cnt_next = '0;
    cnt_next.comm = hdr_q2.comm;

    if (hdr_malformed_q2) begin
      cnt_next.valid = 1'b1;
      cnt_next.idx   = CNT_MALFORMED;
    end else begin
      case (hdr_q2.pkt_type)
        PKT_DATA: begin
          if (ctx_hit) begin
            hdr_forward = 1'b1;
            hdr_payload_forward = 1'b1;
            hdr_class = RXC_CTX_DATA;
          end else if (!comm_rx_rsp.valid) begin
            hdr_forward = 1'b1;
            hdr_class = RXC_NACK_ONLY;
            cnt_next.valid = 1'b1;
            cnt_next.idx = CNT_INVALID_COMM;
          end else if ((gen_active && seq_fresh) || gen_future) begin
            hdr_forward = 1'b1;
            hdr_payload_forward = 1'b1;
            hdr_class = RXC_UNEXPECTED;
          end else if (gen_active) begin
            ctl_push = 1'b1;
            cnt_next.valid = 1'b1;
            cnt_next.idx = CNT_SEQ_DROP;
          end else begin
            cnt_next.valid = 1'b1;
            cnt_next.idx   = CNT_STALE_DROP;
          end
        end
        PKT_RETRY: begin
          if (ctx_hit) begin
            hdr_forward = 1'b1;
            hdr_class   = RXC_RETRY;
          end else begin
            cnt_next.valid = 1'b1;
            cnt_next.idx   = comm_rx_rsp.valid ? CNT_STALE_DROP : CNT_INVALID_COMM;
          end
        end
        default: begin
          if (ctx_hit || (comm_rx_rsp.valid && gen_active && seq_fresh)) begin
            hdr_forward = 1'b1;
            hdr_class = RXC_ABORT;
            abort_next.valid = 1'b1;
            abort_next.ctx_hit = ctx_hit;
            abort_next.comm_valid = comm_rx_rsp.valid;
            abort_next.ctx = ctx_idx;
            abort_next.comm = hdr_q2.comm;
            abort_next.gen = hdr_q2.gen;
            abort_next.seq = hdr_q2.seq;
          end else begin
            cnt_next.valid = 1'b1;
            cnt_next.idx   = comm_rx_rsp.valid ? CNT_STALE_DROP : CNT_INVALID_COMM;
          end
        end
      endcase
    end
  end

  // abort answer for a finished or aborted collective, from rank 0 as no context speaks for it
  always_comb begin
    ctl_answer = '0;
    ctl_answer.handle = user_q2;
    ctl_answer.hdr.pkt_type = PKT_ABORT;
    ctl_answer.hdr.comm = hdr_q2.comm;
    ctl_answer.hdr.gen = hdr_q2.gen;
    ctl_answer.hdr.seq = hdr_q2.seq;
    ctl_answer.hdr.reason = ST_PEER_ABORT;
    ctl_answer.hdr.src_rank = '0;
  end

  // pushes
  always_comb begin
    beat_push = 1'b0;
    side_push = '0;
    line_push = data_q2;
    if (valid_q2 && first_q2) begin
      beat_push = hdr_forward && !hdr_malformed_q2;
      side_push.first = 1'b1;
      side_push.last = (hdr_q2.payload_bytes == '0) || !hdr_payload_forward;
      side_push.keep = keep_q2;
      side_push.hdr.rx_class = hdr_class;
      side_push.hdr.ctx_hit = ctx_hit;
      side_push.hdr.ctx = ctx_idx;
      side_push.hdr.handle = user_q2;
      side_push.hdr.hdr = hdr_q2;
      side_push.hdr.comm_valid = comm_rx_rsp.valid;
      side_push.hdr.gen_active = gen_active;
      if (comm_rx_rsp.valid) begin
        side_push.hdr.quota_blocks = comm_rx_rsp.quota_blocks;
        side_push.hdr.own_rank = comm_rx_rsp.rank;
      end
    end else if (valid_q2 && payload_forward_q) begin
      beat_push = payload_pass_q2 || payload_malformed_q2;
      side_push.last = last_q2 || payload_malformed_q2;
      side_push.keep = payload_malformed_q2 ? '0 : keep_q2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_forward_q <= 1'b0;
    end else if (valid_q2) begin
      if (first_q2) begin
        payload_forward_q <= hdr_payload_forward && !hdr_malformed_q2 &&
            (hdr_q2.payload_bytes != '0);
      end else if (payload_malformed_q2 || last_q2) begin
        payload_forward_q <= 1'b0;
      end
    end
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_seq_abort <= '0;
      rx_cnt_evt   <= '0;
    end else begin
      rx_seq_abort <= '0;
      rx_cnt_evt   <= '0;
      if (valid_q2 && first_q2) begin
        rx_seq_abort <= abort_next;
        rx_cnt_evt   <= cnt_next;
      end else if (valid_q2 && payload_malformed_q2) begin
        rx_cnt_evt.valid <= 1'b1;
        rx_cnt_evt.comm  <= '0;
        rx_cnt_evt.idx   <= CNT_MALFORMED;
      end
    end
  end

  // output queues
  erm_fifo #(
      .data_t(rx_side_t),
      .DEPTH (BEAT_DEPTH)
  ) u_side_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_push),
      .push_ready(side_push_ready),
      .push_data (side_push),
      .pop_valid (side_pop_valid),
      .pop_ready (uxp_rx_beat_ready),
      .pop_data  (side_pop),
      .fill_count(beat_fill)
  );

  erm_fifo #(
      .data_t(line_t),
      .DEPTH (BEAT_DEPTH)
  ) u_line_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_push),
      .push_ready(line_push_ready),
      .push_data (line_push),
      .pop_valid (line_pop_valid),
      .pop_ready (uxp_rx_beat_ready),
      .pop_data  (line_pop),
      .fill_count(line_fill)
  );

  assign rx_uxp_beat_valid = side_pop_valid;

  // The queues are sized by the intake rule, and the settings hold nothing for this unit.
  assign unused_rx = ^{
    regs_all_ctl,
    hdr_q1,
    comm_rx_rsp.drain_pending,
    comm_rx_rsp.drain_oldest,
    side_push_ready,
    line_push_ready,
    line_pop_valid,
    line_fill,
    ctl_push_ready
  };

  always_comb begin
    rx_uxp_beat = '0;
    rx_uxp_beat.first = side_pop.first;
    rx_uxp_beat.last = side_pop.last;
    rx_uxp_beat.keep = side_pop.keep;
    if (side_pop.first) begin
      rx_uxp_beat.hdr = side_pop.hdr;
    end else begin
      rx_uxp_beat.data = line_pop;
    end
  end

  erm_fifo #(
      .data_t(erm_ctl_pkt_t),
      .DEPTH (CTL_DEPTH)
  ) u_ctl_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_q2 && first_q2 && !hdr_malformed_q2 && ctl_push),
      .push_ready(ctl_push_ready),
      .push_data (ctl_answer),
      .pop_valid (rx_tx_ctl_valid),
      .pop_ready (tx_rx_ctl_ready),
      .pop_data  (rx_tx_ctl),
      .fill_count(ctl_fill)
  );

endmodule
