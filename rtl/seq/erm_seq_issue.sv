// Issue pipeline of the sequencer: descriptors for posts, loads, write-backs, abort packets and completions
//
// One work item per cycle is picked, abort packets first and the rest
// round-robin among requesters whose output queue has room. An early step-0
// send is picked only while the match pipeline's host path has room and
// fewer than EARLY_POSTS_IN_FLIGHT of them are between the pick and the port.
// The pick reads the context snapshot written at admission, and one cycle
// later the item leaves as a full descriptor with its addresses, byte counts,
// buffer lines and partner handle.
module erm_seq_issue
  import erm_pkg::*;
  import erm_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // snapshot written at admission
    input logic                          snap_valid,
    input ctx_id_t                       snap_ctx,
    input handle_t      [N_PARTNERS-1:0] snap_handles,
    input rank_t                         snap_rank,
    input dtype_e                        snap_dtype,
    input redop_e                        snap_op,
    input logic                          snap_ftz,
    input logic                          snap_narrow,
    input addr_t                         snap_src_addr,
    input addr_t                         snap_dst_addr,
    input chunk_code_e                   snap_chunk_code,
    input chunk_t                        snap_last_chunk,
    input pkt_bytes_t                    snap_last_bytes,
    input logic         [           7:0] snap_buf_lines,
    input logic         [          63:0] snap_user_tag,
    input ring_id_t                      snap_ring,
    input ring_idx_t                     snap_sq_head,
    input cq_id_t                        snap_cq,
    input erm_ctx_key_t [     N_CTX-1:0] ctx_keys,

    // work from the scheduler
    input  logic       post_valid,
    input  logic       post_live,
    input  pair_item_t post,
    output logic       post_ready,
    input  logic       early_valid,
    input  pair_item_t early,
    output logic       early_ready,
    input  logic       load_valid,
    input  load_item_t load,
    output logic       load_ready,
    input  logic       wb_valid,
    input  wb_item_t   wb,
    output logic       wb_ready,

    // abort packets and completions from the context table
    input  logic          ctl_valid,
    output logic          ctl_ready,
    input  ctx_id_t       ctl_ctx,
    input  logic    [3:0] ctl_slot,
    input  status_e       ctl_reason,
    input  logic          cpl_valid,
    output logic          cpl_ready,
    input  ctx_id_t       cpl_ctx,
    input  status_e       cpl_status,

    // descriptors
    output logic                      seq_uxp_post_valid,
    input  logic                      uxp_seq_post_ready,
    output erm_post_t                 seq_uxp_post,
    output logic                      seq_uxp_post_early,
    input  logic                      uxp_seq_early_room,
    output logic          [N_CTX-1:0] post_hold,
    output logic                      seq_dma_load_valid,
    input  logic                      dma_seq_load_ready,
    output erm_load_req_t             seq_dma_load,
    output logic                      seq_dma_wb_valid,
    input  logic                      dma_seq_wb_ready,
    output erm_wb_req_t               seq_dma_wb,
    output logic                      seq_tx_ctl_valid,
    input  logic                      tx_seq_ctl_ready,
    output erm_ctl_pkt_t              seq_tx_ctl,
    output logic                      cpl_out_valid,
    output logic          [ N_CQ-1:0] cpl_out_cq_hot,
    output ctx_id_t                   cpl_out_ctx,
    output erm_cpl_req_t              cpl_out
);

  localparam int unsigned N_REQ = 5;
  localparam int unsigned EARLY_W = $clog2(EARLY_POSTS_IN_FLIGHT + 1);
  localparam int unsigned POST_DEPTH = 4;
  localparam int unsigned SIDE_DEPTH = 4;
  localparam int unsigned HOLD_W = 3;
  localparam int unsigned PAGE_SHIFT = 10;

  typedef enum logic [2:0] {
    REQ_POST,
    REQ_LOAD,
    REQ_WB,
    REQ_CPL,
    REQ_EARLY,
    REQ_CTL
  } req_e;

  typedef struct packed {
    handle_t [N_PARTNERS-1:0] handles;
    rank_t                    rank;
    dtype_e                   dtype;
    redop_e                   op;
    logic                     ftz;
    logic                     narrow;
    addr_t                    src_addr;
    addr_t                    dst_addr;
    chunk_t                   last_chunk;
    pkt_bytes_t               last_bytes;
    logic [7:0]               buf_lines;
    logic [63:0]              user_tag;
    ring_id_t                 ring;
    ring_idx_t                sq_head;
    cq_id_t                   cq;
  } snap_t;

  // A load keeps its range in the receive fields, a write-back in the send
  // fields. The tag is taken at the pick, because an abort in the next cycle
  // moves the context's tag on and the descriptor must stay dead.
  typedef struct packed {
    req_e        kind;
    inc_t        inc;
    pair_item_t  pair;
    logic [3:0]  slot;
    status_e     status;
    chunk_code_e chunk_code;
  } item_t;

  localparam int unsigned SNAP_W = $bits(snap_t);

  typedef struct packed {
    erm_post_t post;
    logic      early;
  } post_out_t;

  logic          [               N_REQ-1:0] req;
  // the arbiter's index output is used, not its one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [               N_REQ-1:0] rr_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [       $clog2(N_REQ)-1:0] rr_idx;
  logic                                     rr_valid;
  logic                                     ctl_pick;
  logic                                     cpl_first;
  logic                                     pick_valid;
  req_e                                     pick_kind;
  item_t                                    pick;
  logic                                     pick_live;
  snap_t                                    snap_wdata;
  logic          [              SNAP_W-1:0] snap_rdata;
  snap_t                                    snap;
  chunk_code_e                              chunk_code_q    [N_CTX];

  logic                                     i1_valid_q;
  item_t                                    i1_q;
  logic                                     i1_post;
  logic          [$clog2(POST_DEPTH+1)-1:0] post_fill;
  logic          [$clog2(SIDE_DEPTH+1)-1:0] load_fill;
  logic          [$clog2(SIDE_DEPTH+1)-1:0] wb_fill;
  logic          [$clog2(SIDE_DEPTH+1)-1:0] ctl_fill;
  logic                                     cpl_busy;
  logic                                     room_post;
  logic                                     room_load;
  logic                                     room_wb;
  logic                                     room_ctl;
  logic          [             EARLY_W-1:0] early_count_q;
  logic                                     early_pick;
  logic                                     early_leave;

  erm_post_t                                post_desc;
  erm_load_req_t                            load_desc;
  erm_wb_req_t                              wb_desc;
  erm_ctl_pkt_t                             ctl_desc;
  erm_cpl_req_t                             cpl_desc;
  comm_id_t                                 key_comm;
  gen_t                                     key_gen;
  seq_t                                     key_seq;
  logic          [                     4:0] shift;
  addr_t                                    send_offset;
  addr_t                                    recv_offset;
  logic                                     fp8;
  logic                                     narrow;
  dtype_e                                   dst_dtype;
  dtype_e                                   send_dtype;
  addr_t                                    src_offset;
  addr_t                                    dst_send_offset;
  addr_t                                    dst_recv_offset;
  pkt_bytes_t                               dst_bytes;
  addr_t                                    src_at;
  addr_t                                    dst_at;
  pkt_bytes_t                               full_bytes;
  pkt_bytes_t                               send_bytes;
  pkt_bytes_t                               recv_bytes;
  pkt_bytes_t                               src_recv_bytes;
  addr_t                                    src_recv_offset;
  vline_t                                   send_vline;
  vline_t                                   operand_vline;
  vline_t                                   result_vline;
  logic          [                     3:0] partner;
  handle_t                                  handle;
  logic                                     recv_valid;

  // Output queue room is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     post_room;
  logic                                     load_room;
  logic                                     wb_room;
  logic                                     ctl_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Snapshot store
  // ---------------------------------------------------------------------------

  assign snap_wdata = '{
          handles: snap_handles,
          rank: snap_rank,
          dtype: snap_dtype,
          op: snap_op,
          ftz: snap_ftz,
          narrow: snap_narrow,
          src_addr: snap_src_addr,
          dst_addr: snap_dst_addr,
          last_chunk: snap_last_chunk,
          last_bytes: snap_last_bytes,
          buf_lines: snap_buf_lines,
          user_tag: snap_user_tag,
          ring: snap_ring,
          sq_head: snap_sq_head,
          cq: snap_cq
      };

  erm_ram_1r1w #(
      .WIDTH(SNAP_W),
      .DEPTH(N_CTX)
  ) u_snap_ram (
      .clk    (clk),
      .wr_en  (snap_valid),
      .wr_addr(snap_ctx),
      .wr_data(snap_wdata),
      .rd_en  (pick_valid),
      .rd_addr(pick.pair.ctx),
      .rd_data(snap_rdata)
  );

  // the chunk size is kept in flops, so offsets are formed beside the snapshot read
  always_ff @(posedge clk) begin
    if (snap_valid) begin
      chunk_code_q[snap_ctx] <= snap_chunk_code;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: pick
  // ---------------------------------------------------------------------------

  // the item in stage 1 counts against its queue's room
  assign room_post = (32'(post_fill) + 32'(i1_valid_q && i1_post)) < POST_DEPTH;
  assign room_load = (32'(load_fill) + 32'(i1_valid_q && (i1_q.kind == REQ_LOAD))) < SIDE_DEPTH;
  assign room_wb = (32'(wb_fill) + 32'(i1_valid_q && (i1_q.kind == REQ_WB))) < SIDE_DEPTH;
  assign room_ctl = (32'(ctl_fill) + 32'(i1_valid_q && (i1_q.kind == REQ_CTL))) < SIDE_DEPTH;

  // Abort packets go first, in the cycles the abort sequencer leaves them, and
  // then completions. A destroy of many contexts must post all its
  // completions within its time limit, whatever the other contexts are doing.
  assign ctl_pick = ctl_valid && room_ctl;
  assign cpl_first = cpl_valid && !cpl_busy && !ctl_pick;
  assign req[3'(REQ_POST)] = post_valid && room_post && !ctl_pick && !cpl_first;
  assign req[3'(REQ_LOAD)] = load_valid && room_load && !ctl_pick && !cpl_first;
  assign req[3'(REQ_WB)] = wb_valid && room_wb && !ctl_pick && !cpl_first;
  assign req[3'(REQ_CPL)] = cpl_first;
  assign req[3'(REQ_EARLY)] = early_valid && room_post && uxp_seq_early_room &&
      (early_count_q < EARLY_W'(EARLY_POSTS_IN_FLIGHT)) && !ctl_pick && !cpl_first;

  erm_rr_arb #(
      .N(N_REQ)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .gnt_accept(1'b1),
      .gnt       (rr_gnt),
      .gnt_idx   (rr_idx),
      .gnt_valid (rr_valid)
  );

  assign pick_valid = ctl_pick || rr_valid;
  assign pick_kind = ctl_pick ? REQ_CTL : req_e'(rr_idx);
  assign post_ready = rr_valid && (pick_kind == REQ_POST);
  assign early_ready = rr_valid && (pick_kind == REQ_EARLY);
  assign load_ready = rr_valid && (pick_kind == REQ_LOAD);
  assign wb_ready = rr_valid && (pick_kind == REQ_WB);
  assign cpl_ready = rr_valid && (pick_kind == REQ_CPL);
  assign ctl_ready = ctl_pick;

  always_comb begin
    pick = '0;
    pick.kind = pick_kind;
    pick_live = 1'b1;
    unique case (pick_kind)
      REQ_POST: begin
        pick.pair = post;
        pick_live = post_live;
      end
      REQ_EARLY: begin
        pick.pair = early;
      end
      REQ_LOAD: begin
        pick.pair.ctx = load.ctx;
        pick.pair.recv_chunk = load.chunk;
        pick.pair.result_buf = load.buffer;
        pick.pair.recv_line = load.line;
        pick.pair.recv_lines = load.lines;
      end
      REQ_WB: begin
        pick.pair.ctx = wb.ctx;
        pick.pair.send_chunk = wb.chunk;
        pick.pair.send_buf = wb.buffer;
        pick.pair.send_line = wb.line;
        pick.pair.send_lines = wb.lines;
      end
      REQ_CTL: begin
        pick.pair.ctx = ctl_ctx;
        pick.slot = ctl_slot;
        pick.status = ctl_reason;
      end
      default: begin
        pick.pair.ctx = cpl_ctx;
        pick.status   = cpl_status;
      end
    endcase
    pick.chunk_code = chunk_code_q[pick.pair.ctx];
    pick.inc = ctx_keys[pick.pair.ctx].inc;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i1_valid_q <= 1'b0;
      cpl_busy   <= 1'b0;
    end else begin
      i1_valid_q <= pick_valid && pick_live;
      if (cpl_ready) begin
        cpl_busy <= 1'b1;
      end else if (cpl_out_valid) begin
        cpl_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      i1_q <= pick;
    end
  end

  // Early posts counted from the pick to the match pipeline's port, where a
  // dead one is taken as well.
  assign early_pick = early_ready;
  assign early_leave = seq_uxp_post_valid && uxp_seq_post_ready && seq_uxp_post.send.valid &&
      seq_uxp_post.send.early;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_count_q <= '0;
    end else if (early_pick != early_leave) begin
      early_count_q <= early_pick ? early_count_q + 1'b1 : early_count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: sizes, buffers, partner, addresses
  // ---------------------------------------------------------------------------

  function automatic vline_t buffer_line(buf_t buffer, logic [7:0] lines);
    return vline_t'(buffer * lines);
  endfunction

  assign snap = snap_t'(snap_rdata);
  assign i1_post = (i1_q.kind == REQ_POST) || (i1_q.kind == REQ_EARLY);
  assign key_comm = ctx_keys[i1_q.pair.ctx].comm;
  assign key_gen = ctx_keys[i1_q.pair.ctx].gen;
  assign key_seq = ctx_keys[i1_q.pair.ctx].seq;
  // A range of a halving-doubling chunk starts at a line of the chunk, and a
  // count of 0 lines stands for the whole chunk.
  assign shift = 5'(PAGE_SHIFT) + 5'(i1_q.chunk_code);
  assign send_offset = (addr_t'(i1_q.pair.send_chunk) << shift) +
      (addr_t'(i1_q.pair.send_line) << BYTE_OFF_W);
  assign recv_offset = (addr_t'(i1_q.pair.recv_chunk) << shift) +
      (addr_t'(i1_q.pair.recv_line) << BYTE_OFF_W);
  assign full_bytes = pkt_bytes_t'(1) << shift;
  always_comb begin
    if (i1_q.pair.send_lines != '0) begin
      send_bytes = pkt_bytes_t'(i1_q.pair.send_lines) << BYTE_OFF_W;
    end else begin
      send_bytes = (i1_q.pair.send_chunk == snap.last_chunk) ? snap.last_bytes : full_bytes;
    end
    if (i1_q.pair.recv_lines != '0) begin
      recv_bytes = pkt_bytes_t'(i1_q.pair.recv_lines) << BYTE_OFF_W;
    end else begin
      recv_bytes = (i1_q.pair.recv_chunk == snap.last_chunk) ? snap.last_bytes : full_bytes;
    end
  end

  // FP8 source and narrowed destination offsets are a quarter of the FP32 ones
  assign fp8 = is_fp8(snap.dtype);
  assign narrow = fp8 && snap.narrow;
  assign dst_dtype = narrow ? snap.dtype : DT_FP32;
  assign src_offset = fp8 ? (send_offset >> 2) : send_offset;
  assign src_recv_offset = fp8 ? (recv_offset >> 2) : recv_offset;
  assign dst_send_offset = narrow ? (send_offset >> 2) : send_offset;
  assign dst_recv_offset = narrow ? (recv_offset >> 2) : recv_offset;
  assign src_recv_bytes = fp8 ? (recv_bytes >> 2) : recv_bytes;
  assign dst_bytes = narrow ? (send_bytes >> 2) : send_bytes;

  // no send reads the destination, so a host send always reads the source
  assign send_dtype = snap.dtype;
  assign src_at = snap.src_addr + ((i1_q.kind == REQ_LOAD) ? src_recv_offset : src_offset);
  assign dst_at = snap.dst_addr + ((i1_q.kind == REQ_WB) ? dst_send_offset : dst_recv_offset);

  assign send_vline = buffer_line(
      i1_q.pair.send_buf, snap.buf_lines
  ) + vline_t'(i1_q.pair.send_off);
  assign operand_vline = buffer_line(
      i1_q.pair.operand_buf, snap.buf_lines
  ) + vline_t'(i1_q.pair.recv_off);
  assign result_vline = buffer_line(
      i1_q.pair.result_buf, snap.buf_lines
  ) + vline_t'(i1_q.pair.recv_off);

  assign partner = (i1_q.kind == REQ_CTL) ? i1_q.slot : i1_q.pair.handle_slot;
  assign handle = (32'(partner) < N_PARTNERS) ? snap.handles[partner] : '0;
  assign recv_valid = (i1_q.pair.recv_kind != RCV_NONE);

  always_comb begin
    post_desc = '0;
    post_desc.recv.valid = recv_valid;
    post_desc.recv.ctx = i1_q.pair.ctx;
    post_desc.recv.pair = i1_q.pair.recv_chunk[PAIR_W-1:0];
    post_desc.recv.step = i1_q.pair.recv_step;
    post_desc.recv.chunk = i1_q.pair.recv_chunk;
    post_desc.recv.bytes = recv_bytes;
    post_desc.recv.kind = i1_q.pair.recv_kind;
    post_desc.recv.local_left = i1_q.pair.local_left;
    post_desc.recv.dtype = snap.dtype;
    post_desc.recv.op = snap.op;
    post_desc.recv.ftz = snap.ftz;
    post_desc.recv.operand_vline = operand_vline;
    post_desc.recv.result_vline = result_vline;
    post_desc.recv.dst_addr = dst_at;
    post_desc.send.valid = (i1_q.pair.send_src != SRC_NONE);
    post_desc.send.ctx = i1_q.pair.ctx;
    post_desc.send.pair = recv_valid ? i1_q.pair.recv_chunk[PAIR_W-1:0] :
        i1_q.pair.send_chunk[PAIR_W-1:0];
    post_desc.send.handle = handle;
    post_desc.send.comm = key_comm;
    post_desc.send.gen = key_gen;
    post_desc.send.seq = key_seq;
    post_desc.send.step = i1_q.pair.send_step;
    post_desc.send.chunk = i1_q.pair.send_chunk;
    post_desc.send.dtype = snap.dtype;
    post_desc.send.op = snap.op;
    post_desc.send.ftz = snap.ftz;
    post_desc.send.src_rank = snap.rank;
    post_desc.send.bytes = send_bytes;
    post_desc.send.src = i1_q.pair.send_src;
    post_desc.send.src_vline = send_vline;
    post_desc.send.src_addr = src_at;
    post_desc.send.early = i1_q.pair.send_early;
    post_desc.send.inc = i1_q.inc;
    post_desc.send.narrow = narrow;
    post_desc.send.host_dtype = send_dtype;
    post_desc.recv.inc = i1_q.inc;
    post_desc.recv.narrow = narrow;

    load_desc = '{
        ctx: i1_q.pair.ctx,
        pair: i1_q.pair.recv_chunk[PAIR_W-1:0],
        src_addr: src_at,
        bytes: src_recv_bytes,
        dst_vline: result_vline,
        inc: i1_q.inc,
        src_dtype: snap.dtype
    };

    wb_desc = '{
        ctx: i1_q.pair.ctx,
        pair: i1_q.pair.send_chunk[PAIR_W-1:0],
        src_vline: send_vline,
        dst_addr: dst_at,
        bytes: dst_bytes,
        inc: i1_q.inc,
        dst_dtype: dst_dtype
    };

    ctl_desc = '0;
    ctl_desc.handle = handle;
    ctl_desc.hdr.pkt_type = PKT_ABORT;
    ctl_desc.hdr.comm = key_comm;
    ctl_desc.hdr.gen = key_gen;
    ctl_desc.hdr.seq = key_seq;
    ctl_desc.hdr.reason = i1_q.status;
    ctl_desc.hdr.src_rank = snap.rank;

    cpl_desc = '0;
    cpl_desc.cq = snap.cq;
    cpl_desc.entry.user_tag = snap.user_tag;
    cpl_desc.entry.seq = key_seq;
    cpl_desc.entry.status = i1_q.status;
    cpl_desc.entry.gen = key_gen;
    cpl_desc.entry.sq_head = snap.sq_head;
    cpl_desc.entry.ring = snap.ring;
  end

  // Completions leave from a register, one cycle after the other descriptors.
  // The queue of a valid completion is also kept one-hot, for the ready select
  // at the completion port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_out_valid  <= 1'b0;
      cpl_out_cq_hot <= '0;
    end else begin
      cpl_out_valid  <= i1_valid_q && (i1_q.kind == REQ_CPL);
      cpl_out_cq_hot <= (i1_valid_q && (i1_q.kind == REQ_CPL)) ? (N_CQ'(1) << cpl_desc.cq) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (i1_valid_q && (i1_q.kind == REQ_CPL)) begin
      cpl_out     <= cpl_desc;
      cpl_out_ctx <= i1_q.pair.ctx;
    end
  end

  // output queues
  // the post port leaves straight from the queue's head flops
  erm_shift_fifo #(
      .data_t(post_out_t),
      .DEPTH (POST_DEPTH)
  ) u_post_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(i1_valid_q && i1_post),
      .push_ready(post_room),
      .push_data ('{post: post_desc, early: i1_q.pair.early_done}),
      .pop_valid (seq_uxp_post_valid),
      .pop_ready (uxp_seq_post_ready),
      .pop_data  ({seq_uxp_post, seq_uxp_post_early}),
      .fill_count(post_fill)
  );

  erm_fifo #(
      .data_t(erm_load_req_t),
      .DEPTH (SIDE_DEPTH)
  ) u_load_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(i1_valid_q && (i1_q.kind == REQ_LOAD)),
      .push_ready(load_room),
      .push_data (load_desc),
      .pop_valid (seq_dma_load_valid),
      .pop_ready (dma_seq_load_ready),
      .pop_data  (seq_dma_load),
      .fill_count(load_fill)
  );

  erm_fifo #(
      .data_t(erm_wb_req_t),
      .DEPTH (SIDE_DEPTH)
  ) u_wb_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(i1_valid_q && (i1_q.kind == REQ_WB)),
      .push_ready(wb_room),
      .push_data (wb_desc),
      .pop_valid (seq_dma_wb_valid),
      .pop_ready (dma_seq_wb_ready),
      .pop_data  (seq_dma_wb),
      .fill_count(wb_fill)
  );

  erm_fifo #(
      .data_t(erm_ctl_pkt_t),
      .DEPTH (SIDE_DEPTH)
  ) u_ctl_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(i1_valid_q && (i1_q.kind == REQ_CTL)),
      .push_ready(ctl_room),
      .push_data (ctl_desc),
      .pop_valid (seq_tx_ctl_valid),
      .pop_ready (tx_seq_ctl_ready),
      .pop_data  (seq_tx_ctl),
      .fill_count(ctl_fill)
  );

  // Posts counted from the pick to their hand-off to the match pipeline. Once the
  // context aborts, the count keeps its free slot from admission, so a late post
  // always finds its context aborting and is dropped as dead.
  for (genvar c = 0; c < N_CTX; c++) begin : g_hold
    logic [HOLD_W-1:0] count_q;
    logic enter;
    logic leave;

    assign enter = (post_ready && post_live && (post.ctx == ctx_id_t'(c))) ||
        (early_ready && (early.ctx == ctx_id_t'(c)));
    assign leave = seq_uxp_post_valid && uxp_seq_post_ready &&
        (seq_uxp_post.recv.valid ? seq_uxp_post.recv.ctx : seq_uxp_post.send.ctx) ==
        ctx_id_t'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (enter != leave) begin
        count_q <= enter ? count_q + 1'b1 : count_q - 1'b1;
      end
    end

    assign post_hold[c] = (count_q != '0);
  end

endmodule
