// Received payload to host. Each beat is rotated to its host offset and split into the part
// for its own host line and the part for the next one. The second part waits in a carry line
// and merges with the next beat when that beat starts on the same host line. Lines then
// gather into bursts that end at a 4 KiB page, at a gap, at the pair's last line or after
// IDLE_CYCLES without input, and a burst goes out once it is closed. A closed burst that is
// dead by then is dropped with its lines, without AW. The done event of a pair follows the
// write response of the burst that holds its last line, unless the pair is dead by then. After
// an error response for a context, its done events wait until the context shows as dead.
module erm_dma_hostwr
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active,

    input  logic             cmb_dma_hostwr_valid,
    output logic             dma_cmb_hostwr_ready,
    input  erm_hostwr_beat_t cmb_dma_hostwr,
    output logic             dma_uxp_hostwr_done_valid,
    output erm_dma_done_t    dma_uxp_hostwr_done,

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

    // bursts on AXI, from AW to their retirement
    output logic    start_valid,
    output ctx_id_t start_ctx,
    output logic    end_valid,
    output ctx_id_t end_ctx,

    // closed bursts into their queue and dropped from it
    output logic    queue_push_valid,
    output ctx_id_t queue_push_ctx,
    output logic    queue_drop_valid,
    output ctx_id_t queue_drop_ctx
);

  localparam int unsigned BUF_DEPTH = 64;
  localparam int unsigned BURST_DEPTH = 16;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned IDLE_W = $clog2(IDLE_CYCLES + 1);

  typedef struct packed {
    line_addr_t    line;
    logic          mark;
    inc_t          inc;
    erm_dma_done_t done;
    keep_t         strb;
    line_t         data;
  } host_line_t;

  typedef struct packed {
    keep_t strb;
    line_t data;
  } buf_line_t;

  typedef struct packed {
    line_addr_t           line;
    logic [AXI_LEN_W-1:0] len;
    logic                 mark;
    inc_t                 inc;
    erm_dma_done_t        done;
  } burst_t;

  typedef struct packed {
    logic                 drop;
    logic [AXI_LEN_W-1:0] len;
  } w_burst_t;

  // input register
  logic                                 beat_valid;
  logic                                 beat_ready;
  erm_hostwr_beat_t                     beat;
  logic                                 in_ready;

  // split and merge
  line_addr_t                           beat_line;
  logic             [   BYTE_OFF_W-1:0] beat_offset;
  line_t                                rotated;
  keep_t                                strb_low;
  keep_t                                strb_high;
  logic                                 carry_valid_q;
  line_addr_t                           carry_line_q;
  keep_t                                carry_strb_q;
  line_t                                carry_data_q;
  logic                                 tail_q;
  erm_dma_done_t                        tail_done_q;
  inc_t                                 tail_inc_q;
  logic             [       IDLE_W-1:0] idle_q;
  logic                                 idle;
  logic                                 carry_apart;
  host_line_t                           merged;
  logic                                 merged_valid;
  logic                                 merged_ready;
  logic                                 take_beat;

  // burst building
  logic                                 open_q;
  line_addr_t                           open_line_q;
  erm_dma_done_t                        open_done_q;
  inc_t                                 open_inc_q;
  burst_lines_t                         open_count_q;
  logic             [HOST_PAGE_OFF_W:0] open_next_q;
  logic                                 contiguous;
  logic                                 close_open;
  logic                                 close_new;
  burst_t                               burst_in;
  logic                                 burst_push;
  logic                                 burst_push_ready;
  logic                                 buf_push_ready;
  logic                                 line_take;
  burst_lines_t                         new_count;

  // AW and W
  logic                                 burst_valid;
  burst_t                               burst;
  logic                                 retire_space;
  logic                                 len_ready;
  logic                                 len_valid;
  w_burst_t                             len_head;
  logic                                 burst_dead;
  logic                                 burst_drop;
  logic                                 aw_fire;
  logic             [   RETIRE_IDX_W:0] drops_ahead_q;
  logic                                 burst_waited_q;
  logic                                 buf_pop;
  logic                                 end_valid_q;
  ctx_id_t                              end_ctx_q;
  logic             [    AXI_LEN_W-1:0] w_count_q;
  logic                                 buf_valid;
  buf_line_t                            buf_head;
  logic                                 w_fire;

  logic                                 retire_valid;
  retire_tag_t                          retire_tag;
  logic                                 retire_hold;
  logic             [        N_CTX-1:0] err_ctx_q;
  logic             [        N_CTX-1:0] ctx_aborting;
  logic                                 done_valid_q;
  erm_dma_done_t                        done_q;

  assign dma_cmb_hostwr_ready = active && in_ready;

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_pipe_reg #(
      .data_t(erm_hostwr_beat_t)
  ) u_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmb_dma_hostwr_valid && active),
      .in_ready (in_ready),
      .in_data  (cmb_dma_hostwr),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat)
  );

  // rotate to the host offset, bytes below the offset going to the next line
  assign beat_line = beat.dst_addr[ADDR_W-1:BYTE_OFF_W];
  assign beat_offset = beat.dst_addr[BYTE_OFF_W-1:0];
  assign strb_low = beat.keep << beat_offset;
  assign strb_high = (beat_offset == '0) ? '0 : (beat.keep >> ((BYTE_OFF_W + 1)'(LINE_BYTES) - (BYTE_OFF_W + 1)'(beat_offset)));

  erm_dma_rotate u_rotate (
      .cur(beat.data),
      .prev(beat.data),
      .shift((beat_offset == '0) ? shift_t'(LINE_BYTES) : shift_t'(LINE_BYTES) - shift_t'(beat_offset)),
      .out(rotated)
  );

  // next line out of the merge stage
  assign idle = (idle_q == IDLE_W'(IDLE_CYCLES));
  assign carry_apart = carry_valid_q && (carry_line_q != beat_line);

  always_comb begin
    merged_valid = 1'b0;
    take_beat = 1'b0;
    merged.line = carry_line_q;
    merged.mark = 1'b0;
    merged.inc = tail_inc_q;
    merged.done = tail_done_q;
    merged.strb = carry_strb_q;
    merged.data = carry_data_q;
    if (tail_q) begin
      // high part of a pair's last beat
      merged_valid = 1'b1;
      merged.mark  = 1'b1;
    end else if (beat_valid && carry_apart) begin
      merged_valid = 1'b1;
    end else if (beat_valid) begin
      merged_valid = 1'b1;
      take_beat = 1'b1;
      merged.line = beat_line;
      merged.mark = beat.last && (strb_high == '0);
      merged.inc = beat.inc;
      merged.done.ctx = beat.ctx;
      merged.done.pair = beat.pair;
      merged.strb = strb_low | (carry_valid_q ? carry_strb_q : '0);
      for (int unsigned i = 0; i < LINE_BYTES; i++) begin
        merged.data[i*8+:8] = strb_low[i] ? rotated[i*8+:8] : carry_data_q[i*8+:8];
      end
    end else if (carry_valid_q && idle) begin
      merged_valid = 1'b1;
    end
  end

  assign beat_ready = take_beat && merged_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_valid_q <= 1'b0;
      tail_q        <= 1'b0;
      idle_q        <= '0;
    end else begin
      if (merged_valid && merged_ready) begin
        if (take_beat) begin
          carry_valid_q <= (strb_high != '0);
          tail_q        <= beat.last && (strb_high != '0);
        end else begin
          carry_valid_q <= 1'b0;
          tail_q        <= 1'b0;
        end
      end
      if (beat_valid) begin
        idle_q <= '0;
      end else if (!idle) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (merged_valid && merged_ready && take_beat) begin
      carry_line_q <= beat_line + 1'b1;
      carry_strb_q <= strb_high;
      carry_data_q <= rotated;
      tail_done_q.ctx <= beat.ctx;
      tail_done_q.pair <= beat.pair;
      tail_inc_q <= beat.inc;
    end
  end

  // bursts close at a gap, a page end, a pair end or when input stops
  assign contiguous = open_q &&
      (merged.line[LINE_ADDR_W-1:HOST_PAGE_OFF_W] == open_line_q[LINE_ADDR_W-1:HOST_PAGE_OFF_W]) &&
      ({1'b0, merged.line[HOST_PAGE_OFF_W-1:0]} == open_next_q);
  assign new_count = (open_q ? open_count_q : '0) + 1'b1;
  assign line_take = merged_valid && (!open_q || contiguous) && buf_push_ready && burst_push_ready;
  assign merged_ready = line_take;
  assign close_new = line_take && (merged.mark || (merged.line[HOST_PAGE_OFF_W-1:0] == '1));
  assign close_open = open_q && ((merged_valid && !contiguous) || (!merged_valid && idle)) &&
      burst_push_ready;

  assign burst_push = close_open || close_new;
  assign burst_in.line = (close_open || !open_q) ? (close_open ? open_line_q : merged.line) :
      open_line_q;
  assign burst_in.len = close_open ? AXI_LEN_W'(open_count_q - 1'b1) : AXI_LEN_W'(new_count - 1'b1);
  assign burst_in.mark = !close_open && merged.mark;

  // a burst closed without a new line names the pair of its first line
  assign burst_in.inc = close_open ? open_inc_q : merged.inc;
  assign burst_in.done = close_open ? open_done_q : merged.done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_count_q <= '0;
    end else if (close_open) begin
      open_q <= 1'b0;
      open_count_q <= '0;
    end else if (line_take) begin
      open_q <= !close_new;
      open_count_q <= close_new ? '0 : new_count;
    end
  end

  always_ff @(posedge clk) begin
    if (line_take) begin
      if (!open_q) begin
        open_line_q <= merged.line;
        open_done_q <= merged.done;
        open_inc_q  <= merged.inc;
      end
      open_next_q <= {1'b0, merged.line[HOST_PAGE_OFF_W-1:0]} + 1'b1;
    end
  end

  erm_dma_line_fifo #(
      .WIDTH($bits(buf_line_t)),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(line_take),
      .push_ready(buf_push_ready),
      .push_data ({merged.strb, merged.data}),
      .pop_valid (buf_valid),
      .pop_ready (buf_pop),
      .pop_data  (buf_head),
      .fill_count()
  );

  // closed bursts, with the head in flops for its AW request
  erm_shift_fifo #(
      .data_t(burst_t),
      .DEPTH (BURST_DEPTH)
  ) u_bursts (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_push),
      .push_ready(burst_push_ready),
      .push_data (burst_in),
      .pop_valid (burst_valid),
      .pop_ready (aw_fire || burst_drop),
      .pop_data  (burst),
      .fill_count()
  );

  // AW of closed bursts, dead ones dropped here. A live burst waits until the lines of
  // dropped bursts ahead of it have left the buffer, or its W beats would wait on them.
  assign burst_dead = ctx_work_dead(ctx_keys[burst.done.ctx], burst.inc);
  assign aw_valid = burst_valid && burst_waited_q && retire_space && len_ready && !burst_dead &&
      (drops_ahead_q == '0);
  assign aw_burst.line = burst.line;
  assign aw_burst.len = burst.len;
  assign aw_burst.narrow = 1'b0;
  assign aw_fire = aw_valid && aw_ready;
  assign burst_drop = burst_valid && len_ready && burst_dead;
  assign start_valid = aw_fire;
  assign start_ctx = burst.done.ctx;
  assign queue_push_valid = burst_push && burst_push_ready;
  assign queue_push_ctx = burst_in.done.ctx;
  assign queue_drop_valid = burst_drop;
  assign queue_drop_ctx = burst.done.ctx;

  erm_dma_retire u_retire (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (aw_fire),
      .push_tag    ({burst.mark, burst.inc, burst.done}),
      .push_done   (1'b0),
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_ahead_q <= '0;
    end else begin
      drops_ahead_q <= drops_ahead_q + ($bits(drops_ahead_q))'(burst_drop) -
          ($bits(drops_ahead_q))'(len_valid && len_head.drop && buf_pop && w_beat.last);
    end
  end

  // A closed burst asks for AW from its second cycle at the head, when the buffer's RAM can
  // already hand on its last line, so the beat after a fresh AW never waits for the read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_waited_q <= 1'b0;
    end else begin
      burst_waited_q <= burst_valid && !(aw_fire || burst_drop);
    end
  end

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

  // W beats of bursts whose AW has gone, and the lines of dropped bursts
  erm_fifo #(
      .data_t(w_burst_t),
      .DEPTH (RETIRE_DEPTH)
  ) u_lens (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire || burst_drop),
      .push_ready(len_ready),
      .push_data ({burst_drop, burst.len}),
      .pop_valid (len_valid),
      .pop_ready (buf_pop && w_beat.last),
      .pop_data  (len_head),
      .fill_count()
  );

  assign w_valid = len_valid && buf_valid && !len_head.drop;
  assign w_beat.data = buf_head.data;
  assign w_beat.strb = buf_head.strb;
  assign w_beat.last = (w_count_q == len_head.len);
  assign w_fire = w_valid && w_ready;
  assign buf_pop = w_fire || (len_valid && buf_valid && len_head.drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_count_q <= '0;
    end else if (buf_pop) begin
      w_count_q <= w_beat.last ? '0 : w_count_q + 1'b1;
    end
  end

  // done events of live pairs, and the end of every burst a cycle after its retirement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      end_valid_q  <= 1'b0;
    end else begin
      done_valid_q <= retire_valid && retire_tag.mark && !ctx_work_dead(
          ctx_keys[retire_tag.done.ctx], retire_tag.inc
      );
      end_valid_q <= retire_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_valid && retire_tag.mark) begin
      done_q <= retire_tag.done;
    end
    if (retire_valid) begin
      end_ctx_q <= retire_tag.done.ctx;
    end
  end

  assign dma_uxp_hostwr_done_valid = done_valid_q;
  assign dma_uxp_hostwr_done = done_q;
  assign end_valid = end_valid_q;
  assign end_ctx = end_ctx_q;

endmodule
