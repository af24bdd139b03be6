// Sequencer work items and the pair rules of halving-doubling segments
package erm_seq_pkg;
  import erm_pkg::*;

  // buffers of a context, and counts of buffers, chunks or pairs up to 32
  localparam int unsigned BUF_W = PAIR_W;
  localparam int unsigned COUNT_W = PAIR_W + 1;
  localparam int unsigned BLOCK_W = PAIR_W;
  localparam int unsigned SLOT_SEL_W = 4;

  // pair-done events a block of a segment has seen
  localparam int unsigned STAGE_W = 3;

  typedef logic [BUF_W-1:0] buf_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [STAGE_W-1:0] stage_t;

  // Segment pairs expanded at the post queue head: one pair, or two of one
  // step, or every early step-0 send of a segment
  typedef enum logic [2:0] {
    WALK_NONE,
    WALK_HALVE,
    WALK_GATHER,
    WALK_POSTFOLD,
    WALK_EARLY
  } walk_e;

  // per-context settings the scheduler and its work queues share
  typedef struct packed {
    logic       copy;
    logic       fold_odd;
    logic       fold_even;
    logic       barrier;
    logic       segmented;
    logic       one_buffer;
    logic       early_sends;
    logic [3:0] steps;
    count_t     buffers;
    chunk_t     last_chunk;
    rank_t      survivor;
    block_t     seg_mask;
    block_t     tail_block;
  } ctx_cfg_t;

  // One pair, before addresses and handles are looked up. early_done marks a combining pair
  // whose done is answered only with a post, so the match pipeline may report it done before
  // its result is written. send_early marks a halving step-0 send posted at the segment's start.
  typedef struct packed {
    ctx_id_t               ctx;
    chunk_t                send_chunk;
    step_t                 send_step;
    send_src_e             send_src;
    logic                  send_from_dst;
    buf_t                  send_buf;
    logic [SLOT_SEL_W-1:0] handle_slot;
    chunk_t                recv_chunk;
    step_t                 recv_step;
    recv_kind_e            recv_kind;
    logic                  local_left;
    buf_t                  operand_buf;
    buf_t                  result_buf;
    logic                  early_done;
    logic                  send_early;
  } pair_item_t;

  // Post queue entry: a ready pair, or segment pairs formed at the queue head.
  // A walk names its pair by index as segment_pair does, and a twin pair
  // follows at index ^ twin unless twin is 0.
  typedef struct packed {
    pair_item_t pair;
    walk_e      walk;
    logic [2:0] step;
    chunk_t     first;
    buf_t       base;
    block_t     index;
    block_t     twin;
  } post_item_t;

  // load queue entry: count loads of consecutive chunks into consecutive buffers
  typedef struct packed {
    ctx_id_t ctx;
    chunk_t  chunk;
    buf_t    buffer;
    count_t  count;
  } load_item_t;

  typedef struct packed {
    ctx_id_t ctx;
    chunk_t  chunk;
    buf_t    buffer;
  } wb_item_t;

  // run of 2^log buffers or chunk slots
  function automatic logic [N_PAIRS-1:0] run_mask(logic [2:0] log);
    unique case (log)
      3'd0: return N_PAIRS'(32'h0000_0001);
      3'd1: return N_PAIRS'(32'h0000_0003);
      3'd2: return N_PAIRS'(32'h0000_000F);
      3'd3: return N_PAIRS'(32'h0000_00FF);
      3'd4: return N_PAIRS'(32'h0000_FFFF);
      default: return N_PAIRS'(32'hFFFF_FFFF);
    endcase
  endfunction

  // doubling step k of steps from the partial in buffer base + cur
  function automatic pair_item_t step_pair(ctx_id_t ctx, rank_t survivor, chunk_t chunk, buf_t base,
                                           logic [3:0] step, logic [3:0] steps, logic cur);
    pair_item_t item;
    logic [15:0] survivor_bits;
    survivor_bits = 16'(survivor);
    item = '0;
    item.ctx = ctx;
    item.send_chunk = chunk;
    item.recv_chunk = chunk;
    item.send_step = STEP_DOUBLING_BASE + step_t'(step);
    item.send_src = SRC_SCRATCH;
    item.send_buf = base + buf_t'(cur);
    item.handle_slot = 4'(HANDLE_DOUBLING_BASE) + step;
    item.recv_step = item.send_step;
    item.recv_kind = RCV_COMBINE;
    item.local_left = !survivor_bits[step];
    item.operand_buf = base + buf_t'(cur);
    item.result_buf = base + buf_t'(!cur);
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

  // Buffer of a block: a fold survivor keeps the whole segment, any other
  // survivor only the half it keeps at halving step 0.
  function automatic buf_t block_buf(logic fold_even, block_t seg_mask, buf_t base, block_t block);
    return base + (fold_even ? block : (block & (seg_mask >> 1)));
  endfunction

  // Pair of a segment at a halving, allgather or post-fold step. For halving
  // the index picks the received block and for allgather and post-fold the
  // sent block, both counted within the own range in ascending order.
  function automatic pair_item_t segment_pair(
      ctx_id_t ctx, logic fold_even, logic [3:0] steps, block_t own, block_t seg_mask, walk_e walk,
      logic [2:0] step, chunk_t first, buf_t base, block_t index);
    pair_item_t item;
    block_t distance;
    block_t send_block;
    block_t recv_block;
    item = '0;
    item.ctx = ctx;
    unique case (walk)
      WALK_HALVE: begin
        distance = block_t'(1) << (steps - 4'd1 - 4'(step));
        recv_block = (own & ~(distance - 1'b1)) | (index & (distance - 1'b1));
        send_block = recv_block ^ distance;
        item.send_step = STEP_DOUBLING_BASE + step_t'(step);
        item.recv_step = item.send_step;
        item.handle_slot = steps - 4'(step);
        item.recv_kind = RCV_COMBINE;
        item.local_left = ((own & distance) == '0);
        item.operand_buf = block_buf(fold_even, seg_mask, base, recv_block);
        item.result_buf = item.operand_buf;
        item.send_buf = block_buf(fold_even, seg_mask, base, send_block);
        item.send_src = ((step == '0) && !fold_even) ? SRC_HOST : SRC_SCRATCH;
        item.early_done = (4'(step) + 4'd1) < steps;
      end
      WALK_GATHER: begin
        // Blocks received before the last step land in the kept half, so they are stored in their
        // own buffers and every forward is sent from scratch.
        distance = block_t'(1) << step;
        send_block = (own & ~(distance - 1'b1)) | (index & (distance - 1'b1));
        recv_block = send_block ^ distance;
        item.send_step = STEP_ALLGATHER_BASE + step_t'(step);
        item.recv_step = item.send_step;
        item.handle_slot = 4'(HANDLE_DOUBLING_BASE) + 4'(step);
        item.recv_kind = ((4'(step) + 4'd1) < steps) ? RCV_STORE : RCV_HOST;
        item.result_buf = block_buf(fold_even, seg_mask, base, recv_block);
        item.send_buf = block_buf(fold_even, seg_mask, base, send_block);
        item.send_src = SRC_SCRATCH;
      end
      default: begin
        // A kept-half block is still held in scratch and its write-back may not be done yet, so
        // only the other half, written straight to the destination at the last step, is read
        // back from there.
        send_block = index;
        recv_block = '0;
        item.send_step = STEP_POSTFOLD;
        item.handle_slot = 4'(HANDLE_FOLD);
        item.recv_kind = RCV_NONE;
        item.send_buf = block_buf(fold_even, seg_mask, base, send_block);
        item.send_from_dst = ((send_block ^ own) & ~(seg_mask >> 1)) != '0;
        item.send_src = item.send_from_dst ? SRC_HOST : SRC_SCRATCH;
      end
    endcase
    item.send_chunk = first | chunk_t'(send_block);
    item.recv_chunk = first | chunk_t'(recv_block);
    return item;
  endfunction

endpackage
