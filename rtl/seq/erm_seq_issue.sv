// Issue pipeline of the sequencer: descriptors for posts, loads, write-backs, abort packets and completions
//
// One work item per cycle is picked round-robin among the requesters whose
// output queue has room, reads the context snapshot written at admission, and
// two cycles later leaves as a full descriptor. Addresses, byte counts, buffer
// lines, partner handles and operand order are all derived here, so the
// scheduler only tracks chunk numbers, steps and buffers.
module erm_seq_issue
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // snapshot written at admission
    input logic                          snap_valid,
    input ctx_id_t                       snap_ctx,
    input handle_t      [N_PARTNERS-1:0] snap_handles,
    input rank_t                         snap_rank,
    input rank_t                         snap_survivor,
    input dtype_e                        snap_dtype,
    input redop_e                        snap_op,
    input logic                          snap_ftz,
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
    input  logic                    post_valid,
    output logic                    post_ready,
    input  ctx_id_t                 post_ctx,
    input  chunk_t                  post_chunk,
    input  step_t                   post_send_step,
    input  send_src_e               post_send_src,
    input  logic       [PAIR_W-1:0] post_send_buf,
    input  step_t                   post_recv_step,
    input  recv_kind_e              post_recv_kind,
    input  logic       [PAIR_W-1:0] post_operand_buf,
    input  logic       [PAIR_W-1:0] post_result_buf,
    input  logic                    load_valid,
    output logic                    load_ready,
    input  ctx_id_t                 load_ctx,
    input  chunk_t                  load_chunk,
    input  logic       [PAIR_W-1:0] load_buf,
    input  logic                    wb_valid,
    output logic                    wb_ready,
    input  ctx_id_t                 wb_ctx,
    input  chunk_t                  wb_chunk,
    input  logic       [PAIR_W-1:0] wb_buf,

    // abort packets and completions from the context table
    input  logic    ctl_valid,
    output logic    ctl_ready,
    input  ctx_id_t ctl_ctx,
    input  logic    [3:0] ctl_slot,
    input  status_e ctl_reason,
    input  logic    cpl_valid,
    output logic    cpl_ready,
    input  ctx_id_t cpl_ctx,
    input  status_e cpl_status,

    // descriptors
    output logic                      seq_uxp_post_valid,
    input  logic                      uxp_seq_post_ready,
    output erm_post_t                 seq_uxp_post,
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
    output ctx_id_t                   cpl_out_ctx,
    output erm_cpl_req_t              cpl_out
);

  localparam int unsigned BUF_W = PAIR_W;
  localparam int unsigned N_REQ = 5;
  localparam int unsigned POST_DEPTH = 4;
  localparam int unsigned SIDE_DEPTH = 2;
  localparam int unsigned HOLD_W = 3;
  localparam int unsigned PAGE_SHIFT = 10;

  typedef enum logic [2:0] {
    REQ_POST,
    REQ_LOAD,
    REQ_WB,
    REQ_CTL,
    REQ_CPL
  } req_e;

  typedef struct packed {
    handle_t [N_PARTNERS-1:0] handles;
    rank_t                    rank;
    rank_t                    survivor;
    dtype_e                   dtype;
    redop_e                   op;
    logic                     ftz;
    addr_t                    src_addr;
    addr_t                    dst_addr;
    chunk_code_e              chunk_code;
    chunk_t                   last_chunk;
    pkt_bytes_t               last_bytes;
    logic [7:0]               buf_lines;
    logic [63:0]              user_tag;
    ring_id_t                 ring;
    ring_idx_t                sq_head;
    cq_id_t                   cq;
  } snap_t;

  typedef struct packed {
    req_e             kind;
    ctx_id_t          ctx;
    chunk_t           chunk;
    step_t            send_step;
    send_src_e        send_src;
    logic [BUF_W-1:0] send_buf;
    step_t            recv_step;
    recv_kind_e       recv_kind;
    logic [BUF_W-1:0] operand_buf;
    logic [BUF_W-1:0] result_buf;
    logic [3:0]       slot;
    status_e          status;
  } item_t;

  // derived in the second stage
  typedef struct packed {
    item_t        item;
    snap_t        snap;
    erm_ctx_key_t key;
    pkt_bytes_t   bytes;
    addr_t        offset;
    vline_t       send_vline;
    vline_t       operand_vline;
    vline_t       result_vline;
    handle_t      handle;
    logic         local_left;
  } stage_t;

  localparam int unsigned SNAP_W = $bits(snap_t);

  logic [N_REQ-1:0] req;
  logic [N_REQ-1:0] room;
  logic [N_REQ-1:0] gnt;
  logic [$clog2(N_REQ)-1:0] gnt_idx;
  logic gnt_valid;
  item_t pick;
  snap_t snap_wdata;
  logic [SNAP_W-1:0] snap_rdata;
  snap_t snap;

  logic i1_valid_q;
  item_t i1_item_q;
  logic i2_valid_q;
  stage_t i2_q;
  stage_t i1_stage;
  logic [$clog2(POST_DEPTH+1)-1:0] post_fill;
  logic [$clog2(SIDE_DEPTH+1)-1:0] load_fill;
  logic [$clog2(SIDE_DEPTH+1)-1:0] wb_fill;
  logic [$clog2(SIDE_DEPTH+1)-1:0] ctl_fill;
  logic cpl_busy;

  erm_post_t post_desc;
  erm_load_req_t load_desc;
  erm_wb_req_t wb_desc;
  erm_ctl_pkt_t ctl_desc;
  addr_t src_at;
  addr_t dst_at;

  // Output queue room is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic post_room;
  logic load_room;
  logic wb_room;
  logic ctl_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Snapshot store
  // ---------------------------------------------------------------------------

  assign snap_wdata = '{
          handles: snap_handles,
          rank: snap_rank,
          survivor: snap_survivor,
          dtype: snap_dtype,
          op: snap_op,
          ftz: snap_ftz,
          src_addr: snap_src_addr,
          dst_addr: snap_dst_addr,
          chunk_code: snap_chunk_code,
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
      .rd_en  (gnt_valid),
      .rd_addr(pick.ctx),
      .rd_data(snap_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: pick
  // ---------------------------------------------------------------------------

  // Items already in the pipeline count against their queue's room.

  function automatic logic has_room(int unsigned fill, logic first, logic second,
                                    int unsigned depth);
    return (fill + 32'(first) + 32'(second)) < depth;
  endfunction

  assign room[REQ_POST] = has_room(
      32'(post_fill),
      i1_valid_q && (i1_item_q.kind == REQ_POST),
      i2_valid_q && (i2_q.item.kind == REQ_POST),
      POST_DEPTH
  );
  assign room[REQ_LOAD] = has_room(
      32'(load_fill),
      i1_valid_q && (i1_item_q.kind == REQ_LOAD),
      i2_valid_q && (i2_q.item.kind == REQ_LOAD),
      SIDE_DEPTH
  );
  assign room[REQ_WB] = has_room(
      32'(wb_fill),
      i1_valid_q && (i1_item_q.kind == REQ_WB),
      i2_valid_q && (i2_q.item.kind == REQ_WB),
      SIDE_DEPTH
  );
  assign room[REQ_CTL] = has_room(
      32'(ctl_fill),
      i1_valid_q && (i1_item_q.kind == REQ_CTL),
      i2_valid_q && (i2_q.item.kind == REQ_CTL),
      SIDE_DEPTH
  );
  assign room[REQ_CPL] = !cpl_busy;

  assign req[REQ_POST] = post_valid && room[REQ_POST];
  assign req[REQ_LOAD] = load_valid && room[REQ_LOAD];
  assign req[REQ_WB] = wb_valid && room[REQ_WB];
  assign req[REQ_CTL] = ctl_valid && room[REQ_CTL];
  assign req[REQ_CPL] = cpl_valid && room[REQ_CPL];

  erm_rr_arb #(
      .N(N_REQ)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .gnt_accept(1'b1),
      .gnt       (gnt),
      .gnt_idx   (gnt_idx),
      .gnt_valid (gnt_valid)
  );

  assign post_ready = gnt[REQ_POST];
  assign load_ready = gnt[REQ_LOAD];
  assign wb_ready   = gnt[REQ_WB];
  assign ctl_ready  = gnt[REQ_CTL];
  assign cpl_ready  = gnt[REQ_CPL];

  always_comb begin
    pick = '0;
    pick.kind = req_e'(gnt_idx);
    unique case (req_e'(gnt_idx))
      REQ_POST: begin
        pick.ctx = post_ctx;
        pick.chunk = post_chunk;
        pick.send_step = post_send_step;
        pick.send_src = post_send_src;
        pick.send_buf = post_send_buf;
        pick.recv_step = post_recv_step;
        pick.recv_kind = post_recv_kind;
        pick.operand_buf = post_operand_buf;
        pick.result_buf = post_result_buf;
      end
      REQ_LOAD: begin
        pick.ctx = load_ctx;
        pick.chunk = load_chunk;
        pick.operand_buf = load_buf;
      end
      REQ_WB: begin
        pick.ctx = wb_ctx;
        pick.chunk = wb_chunk;
        pick.send_buf = wb_buf;
      end
      REQ_CTL: begin
        pick.ctx = ctl_ctx;
        pick.slot = ctl_slot;
        pick.status = ctl_reason;
      end
      default: begin
        pick.ctx = cpl_ctx;
        pick.status = cpl_status;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i1_valid_q <= 1'b0;
      cpl_busy   <= 1'b0;
    end else begin
      i1_valid_q <= gnt_valid;
      if (gnt[REQ_CPL]) begin
        cpl_busy <= 1'b1;
      end else if (cpl_out_valid) begin
        cpl_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gnt_valid) begin
      i1_item_q <= pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: sizes, buffers, partner
  // ---------------------------------------------------------------------------

  function automatic vline_t buffer_line(logic [BUF_W-1:0] buffer, logic [7:0] lines);
    return vline_t'(buffer * lines);
  endfunction

  assign snap = snap_t'(snap_rdata);

  logic [15:0] survivor_bits;
  assign survivor_bits = 16'(snap.survivor);

  always_comb begin
    logic [3:0] partner;
    logic [3:0] step;
    i1_stage.item = i1_item_q;
    i1_stage.snap = snap;
    i1_stage.key  = ctx_keys[i1_item_q.ctx];
    if (i1_item_q.chunk == snap.last_chunk) begin
      i1_stage.bytes = snap.last_bytes;
    end else begin
      i1_stage.bytes = pkt_bytes_t'(1) << (PAGE_SHIFT + 32'(snap.chunk_code));
    end
    i1_stage.offset = addr_t'(i1_item_q.chunk) << (PAGE_SHIFT + 32'(snap.chunk_code));
    i1_stage.send_vline = buffer_line(i1_item_q.send_buf, snap.buf_lines);
    i1_stage.operand_vline = buffer_line(i1_item_q.operand_buf, snap.buf_lines);
    i1_stage.result_vline = buffer_line(i1_item_q.result_buf, snap.buf_lines);

    // fold and post-fold go to the fold partner, doubling step k to slot 1 + k
    if (i1_item_q.kind == REQ_CTL) begin
      partner = i1_item_q.slot;
    end else if ((i1_item_q.send_step == STEP_FOLD) || (i1_item_q.send_step == STEP_POSTFOLD)) begin
      partner = 4'(HANDLE_FOLD);
    end else begin
      partner = i1_item_q.send_step[3:0];
    end
    i1_stage.handle = (32'(partner) < N_PARTNERS) ? snap.handles[partner[3:0]] : '0;

    // the lower survivor index is the left operand, and so is the even fold rank
    step = i1_item_q.recv_step[3:0] - 4'(STEP_DOUBLING_BASE);
    if (i1_item_q.recv_step == STEP_FOLD) begin
      i1_stage.local_left = 1'b1;
    end else begin
      i1_stage.local_left = !survivor_bits[step];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i2_valid_q <= 1'b0;
    end else begin
      i2_valid_q <= i1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (i1_valid_q) begin
      i2_q <= i1_stage;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: addresses and descriptors
  // ---------------------------------------------------------------------------

  assign src_at = i2_q.snap.src_addr + i2_q.offset;
  assign dst_at = i2_q.snap.dst_addr + i2_q.offset;

  always_comb begin
    post_desc = '0;
    post_desc.recv.valid = (i2_q.item.recv_kind != RCV_NONE);
    post_desc.recv.ctx = i2_q.item.ctx;
    post_desc.recv.pair = i2_q.item.chunk[PAIR_W-1:0];
    post_desc.recv.step = i2_q.item.recv_step;
    post_desc.recv.chunk = i2_q.item.chunk;
    post_desc.recv.bytes = i2_q.bytes;
    post_desc.recv.kind = i2_q.item.recv_kind;
    post_desc.recv.local_left = i2_q.local_left;
    post_desc.recv.dtype = i2_q.snap.dtype;
    post_desc.recv.op = i2_q.snap.op;
    post_desc.recv.ftz = i2_q.snap.ftz;
    post_desc.recv.operand_vline = i2_q.operand_vline;
    post_desc.recv.result_vline = i2_q.result_vline;
    post_desc.recv.dst_addr = dst_at;
    post_desc.send.valid = (i2_q.item.send_src != SRC_NONE);
    post_desc.send.ctx = i2_q.item.ctx;
    post_desc.send.pair = i2_q.item.chunk[PAIR_W-1:0];
    post_desc.send.handle = i2_q.handle;
    post_desc.send.comm = i2_q.key.comm;
    post_desc.send.gen = i2_q.key.gen;
    post_desc.send.seq = i2_q.key.seq;
    post_desc.send.step = i2_q.item.send_step;
    post_desc.send.chunk = i2_q.item.chunk;
    post_desc.send.dtype = i2_q.snap.dtype;
    post_desc.send.op = i2_q.snap.op;
    post_desc.send.ftz = i2_q.snap.ftz;
    post_desc.send.src_rank = i2_q.snap.rank;
    post_desc.send.bytes = i2_q.bytes;
    post_desc.send.src = i2_q.item.send_src;
    post_desc.send.src_vline = i2_q.send_vline;
    post_desc.send.src_addr = src_at;

    load_desc = '{
        ctx: i2_q.item.ctx,
        pair: i2_q.item.chunk[PAIR_W-1:0],
        src_addr: src_at,
        bytes: i2_q.bytes,
        dst_vline: i2_q.operand_vline
    };

    wb_desc = '{
        ctx: i2_q.item.ctx,
        pair: i2_q.item.chunk[PAIR_W-1:0],
        src_vline: i2_q.send_vline,
        dst_addr: dst_at,
        bytes: i2_q.bytes
    };

    ctl_desc = '0;
    ctl_desc.handle = i2_q.handle;
    ctl_desc.hdr.pkt_type = PKT_ABORT;
    ctl_desc.hdr.comm = i2_q.key.comm;
    ctl_desc.hdr.gen = i2_q.key.gen;
    ctl_desc.hdr.seq = i2_q.key.seq;
    ctl_desc.hdr.reason = i2_q.item.status;
    ctl_desc.hdr.src_rank = i2_q.snap.rank;

    cpl_out = '0;
    cpl_out.cq = i2_q.snap.cq;
    cpl_out.entry.user_tag = i2_q.snap.user_tag;
    cpl_out.entry.seq = i2_q.key.seq;
    cpl_out.entry.status = i2_q.item.status;
    cpl_out.entry.gen = i2_q.key.gen;
    cpl_out.entry.sq_head = i2_q.snap.sq_head;
    cpl_out.entry.ring = i2_q.snap.ring;
  end

  assign cpl_out_valid = i2_valid_q && (i2_q.item.kind == REQ_CPL);
  assign cpl_out_ctx   = i2_q.item.ctx;

  // output queues
  erm_fifo #(
      .data_t(erm_post_t),
      .DEPTH (POST_DEPTH)
  ) u_post_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(i2_valid_q && (i2_q.item.kind == REQ_POST)),
      .push_ready(post_room),
      .push_data (post_desc),
      .pop_valid (seq_uxp_post_valid),
      .pop_ready (uxp_seq_post_ready),
      .pop_data  (seq_uxp_post),
      .fill_count(post_fill)
  );

  erm_fifo #(
      .data_t(erm_load_req_t),
      .DEPTH (SIDE_DEPTH)
  ) u_load_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(i2_valid_q && (i2_q.item.kind == REQ_LOAD)),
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
      .push_valid(i2_valid_q && (i2_q.item.kind == REQ_WB)),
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
      .push_valid(i2_valid_q && (i2_q.item.kind == REQ_CTL)),
      .push_ready(ctl_room),
      .push_data (ctl_desc),
      .pop_valid (seq_tx_ctl_valid),
      .pop_ready (tx_seq_ctl_ready),
      .pop_data  (seq_tx_ctl),
      .fill_count(ctl_fill)
  );

  // Posts still on their way to the match pipeline hold back the kill of their
  // context, so a killed context never sees a late post.
  for (genvar c = 0; c < N_CTX; c++) begin : g_hold
    logic [HOLD_W-1:0] count_q;
    logic enter;
    logic leave;

    assign enter = gnt[REQ_POST] && (post_ctx == ctx_id_t'(c));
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
