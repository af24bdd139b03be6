// Sequencer work items and the pair rules of recursive and halving-doubling chunks
package erm_seq_pkg;
  import erm_pkg::*;

  // buffers of a context, and counts of buffers or chunks up to 32
  localparam int unsigned BUF_W = PAIR_W;
  localparam int unsigned COUNT_W = PAIR_W + 1;

  // blocks of a halving-doubling chunk, at most 128 with p' <= C / 128
  localparam int unsigned BLOCK_W = 8;

  localparam int unsigned SLOT_SEL_W = 4;

  typedef logic [BUF_W-1:0] buf_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BLOCK_W-1:0] block_t;

  // line of a chunk or buffer, and a line count where 0 stands for the whole chunk
  typedef logic [CHUNK_LINES_W-1:0] lines_t;

  // per-context settings the scheduler and its work queues share
  typedef struct packed {
    logic       copy;
    logic       fold_odd;
    logic       fold_even;
    logic       barrier;
    logic       halving;
    logic       tail;
    logic       tail_wide;
    logic       one_buffer;
    logic       early_sends;
    logic [3:0] steps;
    logic [2:0] block_log;
    count_t     buffers;
    count_t     hd_window;
    chunk_t     last_chunk;
    rank_t      survivor;
  } ctx_cfg_t;

  // One pair, before addresses and handles are looked up. A halving-doubling
  // pair names one range of lines of its chunk for each half, in the chunk
  // (line) and in its buffer (off), and a count of 0 lines is the whole chunk.
  // early_done marks a combining pair whose done is answered only with a post,
  // so the match pipeline may report it done before its result is written.
  // send_early marks a halving step-0 send posted at the chunk's start.
  typedef struct packed {
    ctx_id_t               ctx;
    chunk_t                send_chunk;
    step_t                 send_step;
    send_src_e             send_src;
    buf_t                  send_buf;
    lines_t                send_line;
    lines_t                send_off;
    lines_t                send_lines;
    logic [SLOT_SEL_W-1:0] handle_slot;
    chunk_t                recv_chunk;
    step_t                 recv_step;
    recv_kind_e            recv_kind;
    logic                  local_left;
    buf_t                  operand_buf;
    buf_t                  result_buf;
    lines_t                recv_line;
    lines_t                recv_off;
    lines_t                recv_lines;
    logic                  early_done;
    logic                  send_early;
  } pair_item_t;

  // load of one range of a chunk into its buffer
  typedef struct packed {
    ctx_id_t ctx;
    chunk_t  chunk;
    buf_t    buffer;
    lines_t  line;
    lines_t  lines;
  } load_item_t;

  // write-back of one range of a chunk from the start of its buffer
  typedef struct packed {
    ctx_id_t ctx;
    chunk_t  chunk;
    buf_t    buffer;
    lines_t  line;
    lines_t  lines;
  } wb_item_t;

  // run of 2^log buffers
  function automatic logic [N_PAIRS-1:0] run_mask(logic [1:0] log);
    unique case (log)
      2'd0: return N_PAIRS'(32'h0000_0001);
      2'd1: return N_PAIRS'(32'h0000_0003);
      default: return N_PAIRS'(32'h0000_000F);
    endcase
  endfunction

  // Doubling step k of steps from the partial in buffer base + cur * stride,
  // where a stride of two units holds a trailing chunk above C / 2.
  function automatic pair_item_t step_pair(ctx_id_t ctx, rank_t survivor, chunk_t chunk, buf_t base,
                                           logic wide, logic [3:0] step, logic [3:0] steps,
                                           logic cur);
    pair_item_t item;
    logic [15:0] survivor_bits;
    buf_t stride;
    survivor_bits = 16'(survivor);
    stride = wide ? buf_t'(2) : buf_t'(1);
    item = '0;
    item.ctx = ctx;
    item.send_chunk = chunk;
    item.recv_chunk = chunk;
    item.send_step = STEP_DOUBLING_BASE + step_t'(step);
    item.send_src = SRC_SCRATCH;
    item.send_buf = base + (cur ? stride : '0);
    item.handle_slot = 4'(HANDLE_DOUBLING_BASE) + step;
    item.recv_step = item.send_step;
    item.recv_kind = RCV_COMBINE;
    item.local_left = !survivor_bits[step];
    item.operand_buf = item.send_buf;
    item.result_buf = base + (cur ? '0 : stride);
    item.early_done = (5'(step) + 5'd1) < 5'(steps);
    return item;
  endfunction

  // fold receive of the even rank, own chunk on the left
  function automatic pair_item_t fold_pair(ctx_id_t ctx, chunk_t chunk, buf_t operand,
                                           buf_t result);
    pair_item_t item;
    item = '0;
    item.ctx = ctx;
    item.send_chunk = chunk;
    item.recv_chunk = chunk;
    item.send_src = SRC_NONE;
    item.recv_step = STEP_FOLD;
    item.recv_kind = RCV_COMBINE;
    item.local_left = 1'b1;
    item.operand_buf = operand;
    item.result_buf = result;
    item.early_done = 1'b1;
    return item;
  endfunction

  // the odd fold rank streams its input from host and takes the result
  // straight to its destination, both in one pair
  function automatic pair_item_t odd_pair(ctx_id_t ctx, chunk_t chunk);
    pair_item_t item;
    item = '0;
    item.ctx = ctx;
    item.send_chunk = chunk;
    item.recv_chunk = chunk;
    item.send_step = STEP_FOLD;
    item.send_src = SRC_HOST;
    item.handle_slot = 4'(HANDLE_FOLD);
    item.recv_step = STEP_POSTFOLD;
    item.recv_kind = RCV_HOST;
    return item;
  endfunction

  function automatic pair_item_t postfold_pair(ctx_id_t ctx, chunk_t chunk, buf_t buffer);
    pair_item_t item;
    item = '0;
    item.ctx = ctx;
    item.send_chunk = chunk;
    item.recv_chunk = chunk;
    item.send_step = STEP_POSTFOLD;
    item.send_src = SRC_SCRATCH;
    item.send_buf = buffer;
    item.handle_slot = 4'(HANDLE_FOLD);
    item.recv_kind = RCV_NONE;
    return item;
  endfunction

  // Pair of a halving-doubling chunk at halving step k (gather = 0) or
  // allgather step k (gather = 1). Ranges start at a block of own with the
  // bits below the step's span cleared, so both halves are found by masks and
  // one shift by the block size. A survivor that does not fold keeps only its
  // half of the chunk, so its buffer offsets drop the half bit. At the last
  // allgather step it takes the other half straight to the destination, and a
  // fold survivor stores it over the half it gave up at halving step 0.
  function automatic pair_item_t hd_pair(ctx_id_t ctx, chunk_t chunk, buf_t base, logic fold_even,
                                         logic early_sends, block_t own, logic [3:0] steps,
                                         logic [2:0] block_log, logic gather, logic [3:0] step);
    pair_item_t item;
    block_t span;
    block_t half;
    block_t keep_mask;
    block_t send_block;
    block_t recv_block;
    half = block_t'(1) << (steps - 4'd1);
    keep_mask = fold_even ? '1 : ~half;
    item = '0;
    item.ctx = ctx;
    item.send_chunk = chunk;
    item.recv_chunk = chunk;
    item.send_buf = base;
    item.operand_buf = base;
    item.result_buf = base;
    item.send_src = SRC_SCRATCH;
    if (!gather) begin
      span = block_t'(1) << (steps - 4'd1 - step);
      recv_block = own & ~(span - 1'b1);
      send_block = recv_block ^ span;
      item.send_step = STEP_DOUBLING_BASE + step_t'(step);
      item.handle_slot = steps - step;
      item.recv_kind = RCV_COMBINE;
      item.local_left = ((own & span) == '0);
      // With steps >= 2 the done of every halving step only posts the next pair.
      item.early_done = (steps >= 4'd2);
      if ((step == '0) && !fold_even) begin
        item.send_src = early_sends ? SRC_NONE : SRC_HOST;
      end
    end else begin
      span = block_t'(1) << step;
      send_block = own & ~(span - 1'b1);
      recv_block = send_block ^ span;
      item.send_step = STEP_ALLGATHER_BASE + step_t'(step);
      item.handle_slot = 4'(HANDLE_DOUBLING_BASE) + step;
      item.recv_kind = (((step + 4'd1) == steps) && !fold_even) ? RCV_HOST : RCV_STORE;
    end
    item.recv_step  = item.send_step;
    item.send_line  = lines_t'(send_block << block_log);
    item.recv_line  = lines_t'(recv_block << block_log);
    item.send_off   = lines_t'((send_block & keep_mask) << block_log);
    item.recv_off   = lines_t'((recv_block & keep_mask) << block_log);
    item.send_lines = lines_t'(span << block_log);
    item.recv_lines = item.send_lines;
    return item;
  endfunction

endpackage
