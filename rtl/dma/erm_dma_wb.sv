// Write-back from scratch to host. A request is planned three ways at once: an AW walker cuts
// the host range into bursts that stay inside 4 KiB pages, a read walker reads the scratch
// lines with one credit per slot of the return buffer, and the realigner shifts the lines to
// the host offset, with strobes on the partial first and last lines. A burst asks for AW only
// once the scratch lines it writes are in the return buffer, so its W beats never wait on
// scratch. The done event follows the write response of the request's last burst once every
// earlier burst has retired. A dead write-back is taken at the port even while the plans are
// full, and dropped. One already planned stops at its next burst. Its remaining bursts retire
// at once, its unread lines enter the return buffer without a scratch read, and the W side
// consumes its lines without writing. A write-back that is dead at its end gets no done event.
// After an error response for a context, its done events wait until the context shows as dead.
module erm_dma_wb
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active,

    input  logic          seq_dma_wb_valid,
    output logic          dma_seq_wb_ready,
    input  erm_wb_req_t   seq_dma_wb,
    output logic          dma_seq_wb_done_valid,
    output erm_dma_done_t dma_seq_wb_done,

    output logic          dma_scr_rd_valid,
    input  logic          scr_dma_rd_ready,
    output erm_scr_addr_t dma_scr_rd_addr,
    input  logic          scr_dma_rd_data_valid,
    input  line_t         scr_dma_rd_data,

    output logic        aw_valid,
    output wr_burst_t   aw_burst,
    output retire_idx_t aw_idx,
    input  logic        aw_ready,

    output logic     w_valid,
    output wr_beat_t w_beat,
    input  logic     w_ready,

    input  logic        b_valid,
    input  retire_idx_t b_idx,
    input  logic        b_err,
    output ctx_id_t     b_ctx,

    input erm_ctx_key_t [N_CTX-1:0] ctx_keys,

    // starts and ends of planned write-backs, two ends each
    output logic    start_valid,
    output ctx_id_t start_ctx,
    output logic    read_end_valid,
    output ctx_id_t read_end_ctx,
    output logic    retire_end_valid,
    output ctx_id_t retire_end_ctx
);

  // two bursts of 32 lines, so the next burst fills while the one before is on W
  localparam int unsigned BUF_DEPTH = 64;
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  // A narrowed burst stops at 1 KiB. Its W beats leave the narrowing unit one every four
  // cycles, so a completion entry behind it still waits about as long as behind a 4 KiB burst.
  localparam int unsigned NARROW_LINES = AXI_MAX_BEATS / 4;
  localparam int unsigned NARROW_OFF_W = $clog2(NARROW_LINES);
  // three plans, so scratch reads run a whole write-back ahead of the one on W
  localparam int unsigned PLAN_DEPTH = 3;

  typedef struct packed {
    line_addr_t    line;
    req_lines_t    lines;
    logic          flush;
    logic          narrow;
    logic [1:0]    narrow_short;
    inc_t          inc;
    erm_dma_done_t done;
  } aw_plan_t;

  typedef struct packed {
    ctx_id_t    ctx;
    inc_t       inc;
    vline_t     vline;
    req_lines_t lines;
  } rd_plan_t;

  // a burst cut by the AW walker, waiting for its AW
  typedef struct packed {
    line_addr_t           line;
    burst_lines_t         lines;
    logic                 last;
    logic [BUF_CNT_W-1:0] claim;
    logic                 narrow;
    inc_t                 inc;
    erm_dma_done_t        done;
  } burst_t;

  typedef struct packed {
    ctx_id_t                    ctx;
    logic [HOST_PAGE_OFF_W-1:0] page_offset;
    req_lines_t                 scratch_lines;
    keep_t                      first_strb;
    keep_t                      last_strb;
    realign_t                   realign;
    dtype_e                     dst_dtype;
  } w_plan_t;

  // request sizing
  logic          [     BYTE_OFF_W-1:0] offset;
  logic          [  CHUNK_BYTES_W+1:0] host_span;
  req_lines_t                          host_lines;
  req_lines_t                          scratch_lines;
  logic                                dst_narrow;
  logic          [  CHUNK_BYTES_W+2:0] fp32_bytes;
  req_lines_t                          fp32_lines;
  logic          [       BYTE_OFF_W:0] end_bytes;
  aw_plan_t                            aw_plan_in;
  rd_plan_t                            rd_plan_in;
  w_plan_t                             w_plan_in;
  logic                                plan_push;
  logic                                aw_plan_ready;
  logic                                rd_plan_ready;
  logic                                w_plan_ready;

  // AW walker and the burst it hands on
  logic                                aw_plan_valid;
  aw_plan_t                            aw_plan;
  logic                                walk;
  logic                                burst_valid_q;
  burst_t                              burst_q;
  logic                                aw_started_q;
  line_addr_t                          aw_line_q;
  req_lines_t                          aw_left_q;
  line_addr_t                          aw_line;
  req_lines_t                          aw_left;
  logic          [  HOST_PAGE_OFF_W:0] page_room;
  burst_lines_t                        burst_lines;
  logic                                burst_last;
  logic                                retire_space;
  logic                                aw_fire;
  logic                                aw_drop;
  logic                                aw_step;
  logic                                aw_abort;
  logic          [      BUF_CNT_W-1:0] buffered_q;
  logic                                buf_push_q1;
  logic          [     RETIRE_IDX_W:0] drops_ahead_q;
  logic          [      BUF_CNT_W-1:0] burst_scratch_lines;
  logic                                burst_tail;
  logic          [      BUF_CNT_W-1:0] burst_claim;
  logic          [  HOST_PAGE_OFF_W:0] narrow_room;
  logic          [  HOST_PAGE_OFF_W:0] burst_room;
  logic                                lines_in;

  // real or dropped, per burst in AW order
  logic                                kind_ready;
  logic                                kind_valid;
  logic                                kind_drop;

  // read walker
  logic                                rd_plan_valid;
  rd_plan_t                            rd_plan;
  req_lines_t                          rd_index_q;
  logic          [      BUF_CNT_W-1:0] inflight_q;
  logic          [      BUF_CNT_W-1:0] buf_count;
  logic                                rd_fire;
  logic                                rd_abort;
  logic                                rd_credit;
  logic                                rd_skip;
  logic                                rd_step;
  logic                                rd_offered_q;

  // write-backs dropped at the port
  logic                                port_drop;

  // return buffer, realigner and W
  logic                                buf_valid;
  logic                                buf_ready;
  line_t                               buf_data;
  logic                                buf_last;
  logic                                narrow_valid;
  logic                                narrow_ready;
  line_t                               narrow_data;
  logic                                narrow_last;
  req_lines_t                          buf_index_q;
  logic                                w_plan_valid;
  logic                                w_plan_pop;
  w_plan_t                             w_plan;
  logic                                line_valid;
  logic                                line_ready;
  line_t                               line_data;
  logic                                line_last;
  req_lines_t                          w_index_q;
  logic          [HOST_PAGE_OFF_W-1:0] w_page_offset;
  logic                                w_narrow;

  logic                                retire_valid;
  retire_tag_t                         retire_tag;
  logic                                retire_hold;
  logic          [          N_CTX-1:0] err_ctx_q;
  logic          [          N_CTX-1:0] ctx_aborting;
  logic                                done_valid_q;
  erm_dma_done_t                       done_q;
  logic                                retire_end_q;

  // sizing
  assign offset = seq_dma_wb.dst_addr[BYTE_OFF_W-1:0];
  assign host_span = (CHUNK_BYTES_W + 2)'(offset) + (CHUNK_BYTES_W + 2)'(seq_dma_wb.bytes) - 1'b1;
  assign host_lines = REQ_LINES_W'(host_span >> BYTE_OFF_W) + 1'b1;
  assign scratch_lines = REQ_LINES_W'(((CHUNK_BYTES_W + 2)'(seq_dma_wb.bytes) - 1'b1) >>
      BYTE_OFF_W) + 1'b1;
  assign end_bytes = (BYTE_OFF_W + 1)'(host_span[BYTE_OFF_W-1:0]) + 1'b1;

  // an FP8 destination is narrowed from four times its bytes in scratch
  assign dst_narrow = is_fp8(seq_dma_wb.dst_dtype);
  assign fp32_bytes = {seq_dma_wb.bytes, 2'b00};
  assign fp32_lines = dst_narrow ? (REQ_LINES_W'((fp32_bytes - 1'b1) >> BYTE_OFF_W) + 1'b1) :
      scratch_lines;

  assign aw_plan_in.line = seq_dma_wb.dst_addr[ADDR_W-1:BYTE_OFF_W];
  assign aw_plan_in.lines = host_lines;
  assign aw_plan_in.flush = (host_lines != scratch_lines);
  assign aw_plan_in.narrow = dst_narrow;
  assign aw_plan_in.narrow_short = dst_narrow ? 2'({scratch_lines, 2'b00} - fp32_lines) : 2'b00;
  assign aw_plan_in.inc = seq_dma_wb.inc;
  assign aw_plan_in.done.ctx = seq_dma_wb.ctx;
  assign aw_plan_in.done.pair = seq_dma_wb.pair;

  assign rd_plan_in.ctx = seq_dma_wb.ctx;
  assign rd_plan_in.inc = seq_dma_wb.inc;
  assign rd_plan_in.vline = seq_dma_wb.src_vline;
  assign rd_plan_in.lines = fp32_lines;

  assign w_plan_in.ctx = seq_dma_wb.ctx;
  assign w_plan_in.page_offset = seq_dma_wb.dst_addr[BYTE_OFF_W+:HOST_PAGE_OFF_W];
  assign w_plan_in.scratch_lines = fp32_lines;
  assign w_plan_in.dst_dtype = seq_dma_wb.dst_dtype;
  assign w_plan_in.first_strb = '1 << offset;
  assign w_plan_in.last_strb = '1 >> ((BYTE_OFF_W + 1)'(LINE_BYTES) - end_bytes);
  assign w_plan_in.realign.shift = (offset == '0) ? shift_t'(LINE_BYTES) :
      shift_t'(LINE_BYTES) - shift_t'(offset);
  assign w_plan_in.realign.skip_first = 1'b0;
  assign w_plan_in.realign.flush = (offset != '0) && (host_lines != scratch_lines);

  assign port_drop = seq_dma_wb_valid && active && ctx_work_dead(
      ctx_keys[seq_dma_wb.ctx], seq_dma_wb.inc
  );
  assign dma_seq_wb_ready = active && ((aw_plan_ready && rd_plan_ready && w_plan_ready) ||
                                       port_drop);
  assign plan_push = seq_dma_wb_valid && dma_seq_wb_ready && !port_drop;
  assign start_valid = plan_push;
  assign start_ctx = seq_dma_wb.ctx;

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // the AW walker's sizing starts from the plan head, so the head sits in flops
  erm_shift_fifo #(
      .data_t(aw_plan_t),
      .DEPTH (PLAN_DEPTH)
  ) u_aw_plan (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(plan_push),
      .push_ready(aw_plan_ready),
      .push_data (aw_plan_in),
      .pop_valid (aw_plan_valid),
      .pop_ready (walk && burst_last),
      .pop_data  (aw_plan),
      .fill_count()
  );

  erm_fifo #(
      .data_t(rd_plan_t),
      .DEPTH (PLAN_DEPTH)
  ) u_rd_plan (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(plan_push),
      .push_ready(rd_plan_ready),
      .push_data (rd_plan_in),
      .pop_valid (rd_plan_valid),
      .pop_ready (rd_step && (rd_index_q == rd_plan.lines - 1'b1)),
      .pop_data  (rd_plan),
      .fill_count()
  );

  erm_fifo #(
      .data_t(w_plan_t),
      .DEPTH (PLAN_DEPTH)
  ) u_w_plan (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(plan_push),
      .push_ready(w_plan_ready),
      .push_data (w_plan_in),
      .pop_valid (w_plan_valid),
      .pop_ready (w_plan_pop),
      .pop_data  (w_plan),
      .fill_count()
  );

  // AW bursts, each inside one 4 KiB page
  assign aw_line = aw_started_q ? aw_line_q : aw_plan.line;
  assign aw_left = aw_started_q ? aw_left_q : aw_plan.lines;
  assign page_room = (HOST_PAGE_OFF_W + 1)'(HOST_PAGE_LINES) - {1'b0, aw_line[HOST_PAGE_OFF_W-1:0]};
  assign narrow_room = (HOST_PAGE_OFF_W + 1)'(NARROW_LINES) -
      (HOST_PAGE_OFF_W + 1)'(aw_line[NARROW_OFF_W-1:0]);
  assign burst_room = aw_plan.narrow ? narrow_room : page_room;
  assign burst_lines = (aw_left < REQ_LINES_W'(burst_room)) ? burst_lines_t'(aw_left) :
      burst_lines_t'(burst_room);
  assign burst_last = (aw_left == REQ_LINES_W'(burst_lines));

  // The last burst of a request with a flush line writes one host line more than it reads.
  assign burst_scratch_lines = BUF_CNT_W'(burst_lines) - BUF_CNT_W'(burst_last && aw_plan.flush);

  // Scratch lines a burst claims from the return buffer. For a narrowed destination each line
  // takes four, less the short tail in the burst that holds the last narrowed line.
  assign burst_tail = burst_last ? !(aw_plan.flush && (burst_lines == burst_lines_t'(1))) :
      (aw_plan.flush && (aw_left == REQ_LINES_W'(burst_lines) + 1'b1));
  assign burst_claim = aw_plan.narrow ?
      (BUF_CNT_W'({burst_scratch_lines, 2'b00}) - BUF_CNT_W'(burst_tail ? aw_plan.narrow_short : 2'b00)) :
      burst_scratch_lines;

  // The walker cuts the next burst while the one before waits for its AW, so a burst reaches
  // the write hub from flops, and bursts still leave one a cycle.
  assign walk = aw_plan_valid && (!burst_valid_q || aw_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
    end else if (!burst_valid_q || aw_step) begin
      burst_valid_q <= aw_plan_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (walk) begin
      burst_q.line   <= aw_line;
      burst_q.lines  <= burst_lines;
      burst_q.last   <= burst_last;
      burst_q.claim  <= burst_claim;
      burst_q.narrow <= aw_plan.narrow;
      burst_q.inc    <= aw_plan.inc;
      burst_q.done   <= aw_plan.done;
    end
  end

  assign lines_in = (buffered_q >= burst_q.claim);

  assign aw_abort = ctx_work_dead(ctx_keys[burst_q.done.ctx], burst_q.inc);
  assign aw_valid = burst_valid_q && retire_space && kind_ready && lines_in && !aw_abort &&
      (drops_ahead_q == '0);
  assign aw_burst.line = burst_q.line;
  assign aw_burst.len = AXI_LEN_W'(burst_q.lines - 1'b1);
  assign aw_burst.narrow = burst_q.narrow;
  assign aw_fire = aw_valid && aw_ready;
  assign aw_drop = burst_valid_q && retire_space && kind_ready && lines_in && aw_abort;
  assign aw_step = aw_fire || aw_drop;

  // Scratch lines in the return buffer that no burst has claimed yet, and dropped bursts whose
  // lines are still to leave. A live burst waits for those lines to go, or its W beats would.
  // A line counts a cycle after its push, when the buffer's RAM can already hand it on, so the
  // beat after a fresh AW never waits for the read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_push_q1   <= 1'b0;
      buffered_q    <= '0;
      drops_ahead_q <= '0;
    end else begin
      buf_push_q1 <= scr_dma_rd_data_valid || rd_skip;
      buffered_q <= buffered_q + BUF_CNT_W'(buf_push_q1) - (aw_step ? burst_q.claim : '0);
      drops_ahead_q <= drops_ahead_q + ($bits(
          drops_ahead_q
      ))'(aw_drop) - ($bits(
          drops_ahead_q
      ))'(kind_valid && kind_drop && line_valid && line_ready && w_beat.last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_started_q <= 1'b0;
    end else if (walk) begin
      aw_started_q <= !burst_last;
    end
  end

  always_ff @(posedge clk) begin
    if (walk) begin
      if (page_room == (HOST_PAGE_OFF_W + 1)'(burst_lines)) begin
        aw_line_q <= {aw_line[LINE_ADDR_W-1:HOST_PAGE_OFF_W] + 1'b1, HOST_PAGE_OFF_W'(0)};
      end else begin
        aw_line_q <= {
          aw_line[LINE_ADDR_W-1:HOST_PAGE_OFF_W],
          aw_line[HOST_PAGE_OFF_W-1:0] + HOST_PAGE_OFF_W'(burst_lines)
        };
      end
      aw_left_q <= aw_left - REQ_LINES_W'(burst_lines);
    end
  end

  erm_dma_retire u_retire (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (aw_step),
      .push_tag    ({burst_q.last, burst_q.inc, burst_q.done}),
      .push_done   (aw_drop),
      .space       (retire_space),
      .push_idx    (aw_idx),
      .mark_valid  (b_valid),
      .mark_idx    (b_idx),
      .mark_err    (b_err),
      .mark_ctx    (b_ctx),
      .retire_hold (retire_hold),
      .retire_valid(retire_valid),
      .retire_tag  (retire_tag),
      .retire_err  ()
  );

  erm_fifo #(
      .data_t(logic),
      .DEPTH (RETIRE_DEPTH)
  ) u_kind (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_step),
      .push_ready(kind_ready),
      .push_data (aw_drop),
      .pop_valid (kind_valid),
      .pop_ready (line_valid && line_ready && w_beat.last),
      .pop_data  (kind_drop),
      .fill_count()
  );

  // contexts with a failed write, until the sequencer shows them aborting
  assign retire_hold = retire_tag.mark && err_ctx_q[retire_tag.done.ctx] && !ctx_work_dead(
      ctx_keys[retire_tag.done.ctx], retire_tag.inc
  );

  for (genvar c = 0; c < N_CTX; c++) begin : g_aborting
    assign ctx_aborting[c] = ctx_keys[c].aborting;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_ctx_q <= '0;
    end else begin
      err_ctx_q <= (err_ctx_q & ~ctx_aborting) | ((b_valid && b_err) ? (N_CTX'(1) << b_ctx) : '0);
    end
  end

  // done event of a live write-back, its end a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      retire_end_q <= 1'b0;
    end else begin
      done_valid_q <= retire_valid && retire_tag.mark && !ctx_work_dead(
          ctx_keys[retire_tag.done.ctx], retire_tag.inc
      );
      retire_end_q <= retire_valid && retire_tag.mark;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_valid && retire_tag.mark) begin
      done_q <= retire_tag.done;
    end
  end

  assign dma_seq_wb_done_valid = done_valid_q;
  assign dma_seq_wb_done = done_q;
  assign retire_end_valid = retire_end_q;
  assign retire_end_ctx = done_q.ctx;

  // Scratch reads, one credit per free slot of the return buffer. Lines of an aborting
  // context go into the buffer unread once no read is in flight, so they keep their order,
  // and a read already offered stays offered.
  assign rd_abort = ctx_work_dead(ctx_keys[rd_plan.ctx], rd_plan.inc) && !rd_offered_q;
  assign rd_credit = ((inflight_q + buf_count) != BUF_CNT_W'(BUF_DEPTH));
  assign dma_scr_rd_valid = rd_plan_valid && rd_credit && !rd_abort;
  assign dma_scr_rd_addr.ctx = rd_plan.ctx;
  assign dma_scr_rd_addr.vline = rd_plan.vline + vline_t'(rd_index_q);
  assign rd_fire = dma_scr_rd_valid && scr_dma_rd_ready;
  assign rd_skip = rd_plan_valid && rd_credit && rd_abort && (inflight_q == '0);
  assign rd_step = rd_fire || rd_skip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_index_q   <= '0;
      inflight_q   <= '0;
      rd_offered_q <= 1'b0;
    end else begin
      if (rd_step) begin
        rd_index_q <= (rd_index_q == rd_plan.lines - 1'b1) ? '0 : rd_index_q + 1'b1;
      end
      inflight_q   <= inflight_q + BUF_CNT_W'(rd_fire) - BUF_CNT_W'(scr_dma_rd_data_valid);
      rd_offered_q <= dma_scr_rd_valid && !scr_dma_rd_ready;
    end
  end

  erm_dma_line_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(scr_dma_rd_data_valid || rd_skip),
      .push_ready(),
      .push_data (scr_dma_rd_data),
      .pop_valid (buf_valid),
      .pop_ready (buf_ready),
      .pop_data  (buf_data),
      .fill_count(buf_count)
  );

  // the last scratch line of the request, counted at the buffer output
  assign buf_last = (buf_index_q == w_plan.scratch_lines - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_index_q <= '0;
    end else if (buf_valid && buf_ready) begin
      buf_index_q <= buf_last ? '0 : buf_index_q + 1'b1;
    end
  end

  // every scratch line of the request has been read or skipped
  assign read_end_valid = buf_valid && buf_ready && buf_last;
  assign read_end_ctx   = w_plan.ctx;

  if (ERM_BUILD == ERM_BUILD_AI) begin : g_fp8
    erm_dma_fp8_wb u_fp8 (
        .clk              (clk),
        .rst_n            (rst_n),
        .buf_fp8_valid    (buf_valid),
        .fp8_buf_ready    (buf_ready),
        .buf_fp8_data     (buf_data),
        .buf_fp8_last     (buf_last),
        .buf_fp8_dtype    (w_plan.dst_dtype),
        .plan_pop         (w_plan_pop),
        .fp8_realign_valid(narrow_valid),
        .realign_fp8_ready(narrow_ready),
        .fp8_realign_data (narrow_data),
        .fp8_realign_last (narrow_last)
    );
  end else begin : g_fp32
    assign narrow_valid = buf_valid;
    assign buf_ready = narrow_ready;
    assign narrow_data = buf_data;
    assign narrow_last = buf_last;
  end

  erm_dma_realign u_realign (
      .clk        (clk),
      .rst_n      (rst_n),
      .param_valid(w_plan_valid),
      .param_ready(w_plan_pop),
      .param      (w_plan.realign),
      .in_valid   (narrow_valid),
      .in_ready   (narrow_ready),
      .in_data    (narrow_data),
      .in_last    (narrow_last),
      .out_valid  (line_valid),
      .out_ready  (line_ready),
      .out_data   (line_data),
      .out_last   (line_last),
      .out_cur    ()
  );

  // W beats with strobes, last at the page end or at the request end
  assign w_page_offset = w_plan.page_offset + HOST_PAGE_OFF_W'(w_index_q);
  assign w_valid = line_valid && kind_valid && !kind_drop;
  assign line_ready = kind_valid && (kind_drop || w_ready);
  assign w_beat.data = line_data;
  assign w_beat.strb = ((w_index_q == '0) ? w_plan.first_strb : '1) &
      (line_last ? w_plan.last_strb : '1);
  // a narrowed burst ends at every 1 KiB boundary
  assign w_narrow = is_fp8(w_plan.dst_dtype);
  assign w_beat.last = line_last || (w_page_offset == '1) ||
      (w_narrow && (w_page_offset[NARROW_OFF_W-1:0] == '1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_index_q <= '0;
    end else if (line_valid && line_ready) begin
      w_index_q <= line_last ? '0 : w_index_q + 1'b1;
    end
  end

endmodule
