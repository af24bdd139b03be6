// Packet builder. Released sends wait in a host queue and a local queue, and a
// fetcher walks each ahead of the builder, one reading scratch lines into a
// payload queue and one asking the DMA engine for host payloads. At every
// packet boundary a queued control packet goes first, otherwise the older of the
// two queue heads starts if it is ready, and the younger one if only it is. A
// send is ready once its payload is at hand and the retries it was stamped with
// have been sent. A host payload flagged as failed is consumed without a packet,
// and its send still reports done, so the match pipeline does not wait for it.
// A send whose context is aborting or whose tag is stale is dropped at its head
// without a packet or a done event.
module erm_pkt_tx
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // data packets released by the match pipeline, host-sourced and local
    input  logic                      uxp_tx_host_send_valid,
    output logic                      tx_uxp_host_send_ready,
    input  erm_send_t                 uxp_tx_host_send,
    input  logic                      uxp_tx_local_send_valid,
    output logic                      tx_uxp_local_send_ready,
    input  erm_send_t                 uxp_tx_local_send,
    input  send_ahead_t               uxp_tx_local_ahead,
    output logic                      tx_uxp_host_start,
    input  logic          [N_CTX-1:0] uxp_tx_ctx_queued,
    output logic                      tx_uxp_send_done_valid,
    output erm_dma_done_t             tx_uxp_send_done,

    // control packets: retries, abort answers, aborts to partners
    input  logic         uxp_tx_ctl_valid,
    output logic         tx_uxp_ctl_ready,
    input  erm_ctl_pkt_t uxp_tx_ctl,
    input  logic         rx_tx_ctl_valid,
    output logic         tx_rx_ctl_ready,
    input  erm_ctl_pkt_t rx_tx_ctl,
    input  logic         seq_tx_ctl_valid,
    output logic         tx_seq_ctl_ready,
    input  erm_ctl_pkt_t seq_tx_ctl,

    // payload from scratch read port B
    output logic          tx_scr_rd_valid,
    input  logic          scr_tx_rd_ready,
    output erm_scr_addr_t tx_scr_rd_addr,
    input  logic          scr_tx_rd_data_valid,
    input  line_t         scr_tx_rd_data,

    // payload from host
    output logic           tx_dma_rd_valid,
    input  logic           dma_tx_rd_ready,
    output erm_txrd_req_t  tx_dma_rd,
    input  logic           dma_tx_beat_valid,
    output logic           tx_dma_beat_ready,
    input  erm_txrd_beat_t dma_tx_beat,

    // transmit stream
    output line_t   m_axis_tx_tdata,
    output keep_t   m_axis_tx_tkeep,
    output logic    m_axis_tx_tlast,
    output handle_t m_axis_tx_tuser,
    output logic    m_axis_tx_tvalid,
    input  logic    m_axis_tx_tready,

    // contexts with a started send, slots with queued sends of an aborted life
    output logic [N_CTX-1:0] tx_uxp_ctx_busy,
    output logic [N_CTX-1:0] tx_seq_ctx_dead,

    // context keys, for dead sends
    input erm_ctx_key_t [N_CTX-1:0] seq_tx_ctx_keys
);

  localparam int unsigned SEND_DEPTH = 8;
  localparam int unsigned CTL_DEPTH = 4;
  // the payload queue holds the largest payload (16 KiB)
  localparam int unsigned PAYLOAD_DEPTH = (1 << (CHUNK_BYTES_W - 1)) / LINE_BYTES;
  localparam int unsigned PAYLOAD_CNT_W = $clog2(PAYLOAD_DEPTH + 1);
  localparam int unsigned BEATS_W = CHUNK_LINES_W + 1;
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned SKIP_DEPTH = 4;

  typedef struct packed {
    line_t         data;
    keep_t         keep;
    logic          last;
    handle_t       user;
    logic          send_done;
    logic          sending;
    erm_dma_done_t done;
  } tx_beat_t;

  // sends and control packets
  logic host_head_valid;
  erm_send_t host_head_send;
  logic host_head_pop;
  logic local_head_valid;
  erm_send_t local_head_send;
  logic local_head_pop;
  logic host_first;
  logic head_valid;
  erm_send_t head_send;
  logic [$clog2(2*SEND_DEPTH+1)-1:0] queued;
  logic scratch_valid;
  erm_send_t scratch_send;
  logic scratch_next;
  logic host_valid;
  erm_send_t host_send;
  logic host_next;
  logic ctl_valid;
  logic ctl_pop;
  erm_ctl_pkt_t ctl_pkt;
  logic ctl_from_uxp;

  // scratch fetch
  logic [BEATS_W-1:0] scratch_beats;
  logic [BEATS_W-1:0] fetch_beat_q;
  logic scratch_reads;
  logic [PAYLOAD_CNT_W-1:0] reads_in_flight_q;
  logic read_fire;
  logic read_pending_q;
  logic payload_valid;
  line_t payload_data;
  logic payload_pop;
  logic payload_push_ready;
  logic [PAYLOAD_CNT_W-1:0] payload_fill;
  logic payload_tag;
  logic [PAYLOAD_CNT_W-1:0] payload_fetched;

  // builder
  logic [STAMP_W-1:0] retries_sent_q;
  logic [STAMP_W-1:0] host_stamp_diff;
  logic [STAMP_W-1:0] local_stamp_diff;
  logic host_stamp_ok;
  logic local_stamp_ok;
  logic stamp_ok;
  logic host_ready;
  logic local_ready;
  logic pick_host;
  logic [BEATS_W-1:0] local_beats;
  logic [BEATS_W-1:0] head_beats;
  logic head_ready;
  logic in_packet_q;
  logic [BEATS_W-1:0] remaining_q;
  send_src_e packet_src_q;
  keep_t packet_tail_keep_q;
  handle_t packet_handle_q;
  erm_dma_done_t packet_done_q;
  logic out_push;
  logic out_ready;
  tx_beat_t out_beat;
  logic out_valid;
  tx_beat_t out_data;
  logic start_ctl;
  logic start_send;
  logic payload_beat;
  erm_hdr_t data_hdr;
  logic unused_tx;

  // host payloads consumed without a packet
  logic skip_start;
  logic skip_beat;
  logic skipping_q;
  logic skip_push_ready;
  logic skip_valid;
  logic skip_pop;
  erm_dma_done_t skip_done;
  erm_dma_done_t skip_done_head;
  logic [$clog2(SKIP_DEPTH+1)-1:0] skip_fill;
  erm_dma_done_t head_done;
  logic out_done;

  // dead sends
  logic host_dead;
  logic local_dead;
  logic scratch_hold;
  logic local_drop;
  logic local_fetch_at_head;
  logic local_fetch_behind;
  logic scratch_dropped;
  logic [PAYLOAD_CNT_W:0] drop_lines;
  logic [PAYLOAD_CNT_W:0] discard_q;
  logic payload_discard;
  logic skip_live;
  logic skip_live_q;

  function automatic logic [BEATS_W-1:0] beats_of(pkt_bytes_t bytes);
    return BEATS_W'((bytes + pkt_bytes_t'(LINE_BYTES - 1)) >> BYTE_OFF_W);
  endfunction

  function automatic keep_t tail_keep_of(logic [BYTE_OFF_W-1:0] tail);
    return (tail == '0) ? '1 : ~('1 << tail);
  endfunction

  erm_pkt_tx_sendq #(
      .DEPTH(SEND_DEPTH)
  ) u_sendq (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_push_valid    (uxp_tx_host_send_valid),
      .host_push_ready    (tx_uxp_host_send_ready),
      .host_push_data     (uxp_tx_host_send),
      .local_push_valid   (uxp_tx_local_send_valid),
      .local_push_ready   (tx_uxp_local_send_ready),
      .local_push_data    (uxp_tx_local_send),
      .local_push_ahead   (uxp_tx_local_ahead),
      .host_head_valid    (host_head_valid),
      .host_head_data     (host_head_send),
      .host_head_pop      (host_head_pop),
      .local_head_valid   (local_head_valid),
      .local_head_data    (local_head_send),
      .local_head_pop     (local_head_pop),
      .host_first         (host_first),
      .local_drop         (local_drop),
      .local_fetch_at_head(local_fetch_at_head),
      .local_fetch_behind (local_fetch_behind),
      .scratch_dropped    (scratch_dropped),
      .scratch_valid      (scratch_valid),
      .scratch_data       (scratch_send),
      .scratch_next       (scratch_next),
      .host_valid         (host_valid),
      .host_data          (host_send),
      .host_next          (host_next),
      .queued             (queued)
  );

  erm_pkt_tx_arb #(
      .DEPTH(CTL_DEPTH)
  ) u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .uxp_tx_ctl_valid(uxp_tx_ctl_valid),
      .tx_uxp_ctl_ready(tx_uxp_ctl_ready),
      .uxp_tx_ctl      (uxp_tx_ctl),
      .rx_tx_ctl_valid (rx_tx_ctl_valid),
      .tx_rx_ctl_ready (tx_rx_ctl_ready),
      .rx_tx_ctl       (rx_tx_ctl),
      .seq_tx_ctl_valid(seq_tx_ctl_valid),
      .tx_seq_ctl_ready(tx_seq_ctl_ready),
      .seq_tx_ctl      (seq_tx_ctl),
      .ctl_valid       (ctl_valid),
      .ctl_pop         (ctl_pop),
      .ctl_pkt         (ctl_pkt),
      .ctl_from_uxp    (ctl_from_uxp)
  );

  // host payload requests, early and in send order
  assign tx_dma_rd_valid = host_valid;
  assign tx_dma_rd.ctx = host_send.ctx;
  assign tx_dma_rd.src_addr = host_send.src_addr;
  assign tx_dma_rd.bytes = is_fp8(host_send.host_dtype) ? (host_send.bytes >> 2) : host_send.bytes;
  assign tx_dma_rd.inc = host_send.inc;
  assign tx_dma_rd.src_dtype = host_send.host_dtype;
  assign host_next = dma_tx_rd_ready;

  // scratch payload reads
  // A read is issued only when the payload queue can take its data, counting
  // every read in flight, because read data arrives without a ready.
  assign scratch_beats = beats_of(scratch_send.bytes);
  // The fetcher waits at a dead send that has not started until the builder drops it, and passes
  // a dropped one without reading. A started send is read to its end.
  // A read that was offered stays offered with its address until scratch takes it, even when
  // its send has just died, so the send is dropped only after that read has gone.
  assign scratch_hold = scratch_valid && !local_fetch_behind && !read_pending_q && ctx_work_dead(
      seq_tx_ctx_keys[scratch_send.ctx], scratch_send.inc
  );
  assign scratch_reads = read_pending_q || (scratch_valid && (scratch_send.src == SRC_SCRATCH) &&
      (scratch_send.bytes != '0) && !scratch_dropped && !scratch_hold);
  assign tx_scr_rd_valid = read_pending_q || (scratch_reads &&
      ((payload_fetched < PAYLOAD_CNT_W'(PAYLOAD_DEPTH)) || payload_pop));
  assign tx_scr_rd_addr.ctx = scratch_send.ctx;
  assign tx_scr_rd_addr.vline = scratch_send.src_vline + vline_t'(fetch_beat_q);
  assign read_fire = tx_scr_rd_valid && scr_tx_rd_ready;
  assign scratch_next = scratch_reads ? (read_fire && (fetch_beat_q == scratch_beats - 1'b1)) :
      !scratch_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_beat_q <= '0;
      reads_in_flight_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= tx_scr_rd_valid && !scr_tx_rd_ready;
      if (read_fire) begin
        fetch_beat_q <= scratch_next ? '0 : fetch_beat_q + 1'b1;
      end else if (local_drop && local_fetch_at_head) begin
        fetch_beat_q <= '0;
      end
      if (read_fire != scr_tx_rd_data_valid) begin
        reads_in_flight_q <= read_fire ? reads_in_flight_q + 1'b1 : reads_in_flight_q - 1'b1;
      end
    end
  end

  // payload lines, in a two-port RAM with the oldest two staged in flops
  erm_dma_hold_queue #(
      .tag_t (logic),
      .data_t(line_t),
      .DEPTH (PAYLOAD_DEPTH)
  ) u_payload_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(scr_tx_rd_data_valid),
      .push_ready(payload_push_ready),
      .push_tag  (1'b0),
      .push_data (scr_tx_rd_data),
      .pop_valid (payload_valid),
      .pop_ready (payload_pop),
      .pop_tag   (payload_tag),
      .pop_data  (payload_data),
      .fill_count(payload_fill)
  );

  // The builder counts beats itself, credits keep the payload queue from
  // overflowing, and each reader of the send queue uses its own fields. The
  // older head's readiness is watched by the checker only.
  assign unused_tx = ^{
      payload_push_ready, head_send, host_head_send, local_head_send, scratch_send, host_send,
      skip_fill, queued, head_valid, stamp_ok, payload_tag
  };

  // Start rules at a packet boundary. Host sends hold only nonzero host payloads, so a ready
  // host head has its first beat waiting, and it never starts while a failed payload drains.
  assign host_stamp_diff = retries_sent_q - host_head_send.stamp;
  assign local_stamp_diff = retries_sent_q - local_head_send.stamp;
  assign host_stamp_ok = !host_stamp_diff[STAMP_W-1];
  assign local_stamp_ok = !local_stamp_diff[STAMP_W-1];
  assign host_ready = host_head_valid && host_stamp_ok && dma_tx_beat_valid &&
      !dma_tx_beat.err && !skipping_q && !host_dead;

  // A scratch send starts only once every one of its lines has been read and the first is
  // queued. Port B can trail a slower read or write stream through the banks and lose every
  // third cycle or so for a whole packet, so no shorter head start rules out a hole. A read
  // returns exactly SCRATCH_RD_LAT cycles after it was taken, so a line in flight is as good
  // as queued, and a short packet starts up to two cycles before its last line is in. Lines
  // still to be thrown away for a dropped send must leave the queue first.
  assign local_beats = beats_of(local_head_send.bytes);
  assign payload_fetched = payload_fill + reads_in_flight_q;
  assign local_ready = local_head_valid && local_stamp_ok && !local_dead && (discard_q == '0) &&
      ((local_head_send.bytes == '0) ||
       ((payload_fill != '0) && (BEATS_W'(payload_fetched) >= local_beats)));
  assign pick_host = host_ready && (host_first || !local_ready);

  // the head the builder starts, or else the older one
  assign head_valid = host_head_valid || local_head_valid;
  assign head_send = (pick_host || (host_first && !local_ready)) ? host_head_send : local_head_send;
  assign head_beats = beats_of(head_send.bytes);
  assign head_ready = host_ready || local_ready;
  assign stamp_ok = host_first ? host_stamp_ok : local_stamp_ok;

  assign start_ctl = out_ready && !in_packet_q && ctl_valid;
  assign start_send = out_ready && !in_packet_q && !ctl_valid && head_ready;
  assign payload_beat = out_ready && in_packet_q &&
      ((packet_src_q == SRC_HOST) ? dma_tx_beat_valid : payload_valid);

  // A failed host payload is seen on its first beat, before any header. A dead host head
  // drains its payload as soon as no host packet holds the DMA beats.
  assign host_dead = host_head_valid && ctx_work_dead(
      seq_tx_ctx_keys[host_head_send.ctx], host_head_send.inc
  );
  assign skip_start = !skipping_q && host_head_valid && dma_tx_beat_valid && skip_push_ready &&
      (host_dead ? !(in_packet_q && packet_src_q == SRC_HOST) :
                   (!in_packet_q && !ctl_valid && dma_tx_beat.err));
  assign skip_beat = (skip_start || skipping_q) && dma_tx_beat_valid;
  assign skip_live = skip_start ? !host_dead : skip_live_q;

  // dead local head: dropped at once, its prefetched lines thrown away
  assign local_dead = local_head_valid && ctx_work_dead(
      seq_tx_ctx_keys[local_head_send.ctx], local_head_send.inc
  );
  assign local_drop = local_dead && !(local_fetch_at_head && read_pending_q);
  // Only lines that fit the payload queue can have been read for a send that has not started.
  assign drop_lines = local_fetch_at_head ? (PAYLOAD_CNT_W + 1)'(fetch_beat_q) :
      (!local_fetch_behind && (local_head_send.src == SRC_SCRATCH)) ?
      (PAYLOAD_CNT_W + 1)'(local_beats) : '0;
  assign payload_discard = (discard_q != '0) && payload_valid &&
      !(in_packet_q && packet_src_q != SRC_HOST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= '0;
    end else if (local_drop || payload_discard) begin
      discard_q <= discard_q + (local_drop ? drop_lines : '0) -
          (PAYLOAD_CNT_W + 1)'(payload_discard);
    end
  end

  assign ctl_pop = start_ctl;
  assign host_head_pop = (start_send && pick_host) || skip_start;
  assign local_head_pop = start_send && !pick_host;
  assign payload_pop = (payload_beat && (packet_src_q != SRC_HOST)) || payload_discard;
  assign tx_dma_beat_ready = (payload_beat && (packet_src_q == SRC_HOST)) || skip_beat;

  // data header
  always_comb begin
    data_hdr = '0;
    data_hdr.pkt_type = PKT_DATA;
    data_hdr.flags[HDR_FLAG_RESEND] = head_send.resend;
    data_hdr.flags[HDR_FLAG_FTZ] = head_send.ftz;
    data_hdr.flags[HDR_FLAG_NARROW] = head_send.narrow;
    data_hdr.comm = head_send.comm;
    data_hdr.gen = head_send.gen;
    data_hdr.seq = head_send.seq;
    data_hdr.step = head_send.step;
    data_hdr.chunk = head_send.chunk;
    data_hdr.dtype = head_send.dtype;
    data_hdr.op = head_send.op;
    data_hdr.src_rank = head_send.src_rank;
    data_hdr.payload_bytes = 32'(head_send.bytes);
  end

  // beat to the output register
  always_comb begin
    out_push = start_ctl || start_send || payload_beat;
    out_beat = '0;
    out_beat.keep = '1;
    if (start_ctl) begin
      out_beat.data[HDR_W-1:0] = ctl_pkt.hdr;
      out_beat.last = 1'b1;
      out_beat.user = ctl_pkt.handle;
    end else if (start_send) begin
      out_beat.data[HDR_W-1:0] = data_hdr;
      out_beat.last = (head_send.bytes == '0);
      out_beat.user = head_send.handle;
      out_beat.send_done = (head_send.bytes == '0);
      out_beat.sending = 1'b1;
      out_beat.done.ctx = head_send.ctx;
      out_beat.done.pair = head_send.pair;
    end else begin
      out_beat.data = (packet_src_q == SRC_HOST) ? dma_tx_beat.data : payload_data;
      out_beat.last = (remaining_q == BEATS_W'(1));
      out_beat.keep = out_beat.last ? packet_tail_keep_q : '1;
      out_beat.user = packet_handle_q;
      out_beat.send_done = out_beat.last;
      out_beat.sending = 1'b1;
      out_beat.done = packet_done_q;
    end
  end

  // packet state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      remaining_q <= '0;
      retries_sent_q <= '0;
    end else begin
      if (start_send) begin
        in_packet_q <= (head_send.bytes != '0);
        remaining_q <= head_beats;
      end else if (payload_beat) begin
        in_packet_q <= (remaining_q != BEATS_W'(1));
        remaining_q <= remaining_q - 1'b1;
      end
      if (start_ctl && ctl_from_uxp) begin
        retries_sent_q <= retries_sent_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skipping_q  <= 1'b0;
      skip_live_q <= 1'b0;
    end else if (skip_beat) begin
      skipping_q  <= !dma_tx_beat.last;
      skip_live_q <= skip_live;
    end
  end

  always_ff @(posedge clk) begin
    if (skip_start) begin
      skip_done <= head_done;
    end
  end

  assign head_done.ctx  = host_head_send.ctx;
  assign head_done.pair = host_head_send.pair;

  // done events of skipped sends wait for a cycle without a packet's own
  erm_fifo #(
      .data_t(erm_dma_done_t),
      .DEPTH (SKIP_DEPTH)
  ) u_skip_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(skip_beat && dma_tx_beat.last && skip_live),
      .push_ready(skip_push_ready),
      .push_data (skip_start ? head_done : skip_done),
      .pop_valid (skip_valid),
      .pop_ready (skip_pop),
      .pop_data  (skip_done_head),
      .fill_count(skip_fill)
  );

  always_ff @(posedge clk) begin
    if (start_send) begin
      packet_src_q <= head_send.src;
      packet_tail_keep_q <= tail_keep_of(head_send.bytes[BYTE_OFF_W-1:0]);
      packet_handle_q <= head_send.handle;
      packet_done_q.ctx <= head_send.ctx;
      packet_done_q.pair <= head_send.pair;
    end
  end

  // output register
  erm_pipe_reg #(
      .data_t(tx_beat_t)
  ) u_out_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_ready),
      .in_data  (out_beat),
      .out_valid(out_valid),
      .out_ready(m_axis_tx_tready),
      .out_data (out_data)
  );

  assign m_axis_tx_tvalid = out_valid;
  assign m_axis_tx_tdata = out_data.data;
  assign m_axis_tx_tkeep = out_data.keep;
  assign m_axis_tx_tlast = out_data.last;
  assign m_axis_tx_tuser = out_data.user;

  assign out_done = out_valid && m_axis_tx_tready && out_data.send_done;
  assign skip_pop = skip_valid && !out_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_uxp_send_done_valid <= 1'b0;
    end else begin
      tx_uxp_send_done_valid <= out_done || skip_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (skip_pop) begin
      tx_uxp_send_done <= skip_done_head;
    end else if (out_valid && m_axis_tx_tready) begin
      tx_uxp_send_done <= out_data.done;
    end
  end

  // Busy contexts: the packet being built, a data beat in the output register, and the send
  // whose done goes out this cycle. At most two data packets overlap, one finishing in the
  // register while the next is built, so three one-hot terms cover every started send.
  always_comb begin
    tx_uxp_ctx_busy = '0;
    if (in_packet_q) begin
      tx_uxp_ctx_busy[packet_done_q.ctx] = 1'b1;
    end
    if (out_valid && out_data.sending) begin
      tx_uxp_ctx_busy[out_data.done.ctx] = 1'b1;
    end
    if (tx_uxp_send_done_valid) begin
      tx_uxp_ctx_busy[tx_uxp_send_done.ctx] = 1'b1;
    end
  end

  // Queued sends per slot. They count as dead once the slot's key shows aborting, and the slot
  // is not admitted again before they have left, so their tags cannot come round.
  localparam int unsigned QUEUED_W = $clog2(2 * SEND_DEPTH + 1);

  typedef logic [QUEUED_W-1:0] queued_t;

  queued_t queued_q[N_CTX];
  logic    host_queue_push;
  logic    local_queue_push;
  logic    host_queue_pop;
  logic    local_queue_pop;

  assign host_queue_push = uxp_tx_host_send_valid && tx_uxp_host_send_ready;
  assign local_queue_push = uxp_tx_local_send_valid && tx_uxp_local_send_ready;
  assign host_queue_pop = host_head_pop && host_head_valid;
  assign local_queue_pop = (local_head_pop || local_drop) && local_head_valid;

  // Host starts, dead ones included, keep the match pipeline's count of host sends ahead of
  // each local send.
  assign tx_uxp_host_start = host_queue_pop;

  for (genvar c = 0; c < N_CTX; c++) begin : g_queued
    queued_t up;
    queued_t down;

    assign up = queued_t'(host_queue_push && (uxp_tx_host_send.ctx == ctx_id_t'(c))) +
        queued_t'(local_queue_push && (uxp_tx_local_send.ctx == ctx_id_t'(c)));
    assign down = queued_t'(host_queue_pop && (host_head_send.ctx == ctx_id_t'(c))) +
        queued_t'(local_queue_pop && (local_head_send.ctx == ctx_id_t'(c)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_q[c] <= '0;
      end else if ((up != '0) || (down != '0)) begin
        queued_q[c] <= queued_q[c] + up - down;
      end
    end

    assign tx_seq_ctx_dead[c] = seq_tx_ctx_keys[c].aborting &&
        ((queued_q[c] != '0) || uxp_tx_ctx_queued[c]);
  end

endmodule
