// Pair scheduler: per-unit state of every context and the work it releases
//
// A unit is one chunk, or one halving-doubling segment of p' chunks, and owns
// the slot of its first chunk. One event per cycle (load done, write-back
// done, pair done or a unit start) reads the slot, advances it and pushes at
// most one post item, one load and one write-back. A chunk walks through load,
// fold, doubling steps and write-back or post-fold. A segment keeps per block
// the number of its pair-done events, which tells which step a done belongs
// to, and releases each next pair as soon as the blocks it needs have reached
// their step, so a pair never waits for the rest of its step.
module erm_seq_sched
  import erm_pkg::*;
  import erm_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // context state
    input logic     [N_CTX-1:0] ctx_abort,
    input ctx_cfg_t             ctx_cfg     [N_CTX],
    input logic     [N_CTX-1:0] tail_started,
    input inc_t                 ctx_inc     [N_CTX],

    // unit starts
    input  logic    start_valid,
    output logic    start_take,
    input  ctx_id_t start_ctx,
    input  chunk_t  start_chunk,
    input  buf_t    start_base,
    input  logic    start_seg,
    output logic    start_pending,

    // events
    input  logic          dma_seq_load_done_valid,
    input  erm_dma_done_t dma_seq_load_done,
    input  logic          dma_seq_wb_done_valid,
    input  erm_dma_done_t dma_seq_wb_done,
    input  logic          uxp_seq_pair_done_valid,
    input  erm_dma_done_t uxp_seq_pair_done,
    output logic          progress_valid,
    output ctx_id_t       progress_ctx,

    // end of a unit
    output logic                  free_valid,
    output ctx_id_t               free_ctx,
    output logic    [N_PAIRS-1:0] free_buf_mask,
    output logic    [N_PAIRS-1:0] free_slot_mask,

    // work
    output logic             post_early,
    output logic             post_push,
    output post_item_t       post_item,
    output logic             load_push,
    output load_item_t       load_item,
    output logic             wb_push,
    output wb_item_t         wb_item,
    output logic             add_valid,
    output ctx_id_t          add_ctx,
    output logic       [6:0] add_amount,
    output logic             done_valid,
    output ctx_id_t          done_ctx
);

  localparam int unsigned SLOT_IDX_W = CTX_W + PAIR_W;
  localparam int unsigned LOAD_DONE_DEPTH = 16;
  localparam int unsigned WB_DONE_DEPTH = 16;
  localparam int unsigned PAIR_DONE_DEPTH = 32;

  typedef enum logic [2:0] {
    PH_LOAD,
    PH_FOLD,
    PH_STEP,
    PH_FINAL,
    PH_HOST,
    PH_SEG
  } phase_e;

  // A segment counts the pairs of its last step (post-fold for a fold
  // survivor) in count, and keeps its block stages beside.
  typedef struct packed {
    chunk_t               chunk;
    buf_t                 base;
    logic                 seg;
    phase_e               phase;
    logic [3:0]           step;
    logic                 cur;
    count_t               wb_open;
    logic                 pf_open;
    count_t               count;
    stage_t [N_PAIRS-1:0] stage;
  } slot_t;

  typedef enum logic [1:0] {
    EV_LOAD,
    EV_WB,
    EV_PAIR,
    EV_START
  } event_e;

  // done events keep the tag of their context at arrival
  typedef struct packed {
    erm_dma_done_t done;
    inc_t          inc;
  } tagged_done_t;

  typedef struct packed {
    event_e            kind;
    inc_t              inc;
    ctx_id_t           ctx;
    chunk_t            chunk;
    logic [PAIR_W-1:0] slot;
    buf_t              base;
    logic              seg;
  } event_t;

  localparam int unsigned SLOT_W = $bits(slot_t);

  // event queues
  logic load_evt_valid;
  logic load_evt_ready;
  tagged_done_t load_evt;
  logic wb_evt_valid;
  logic wb_evt_ready;
  tagged_done_t wb_evt;
  logic pair_evt_valid;
  logic pair_evt_ready;
  tagged_done_t pair_evt;
  logic queued_any;
  logic load_direct;
  logic wb_direct;
  logic pair_direct;

  // stage 0
  logic e0_valid;
  event_t e0_evt;
  logic e0_seg_ctx;
  logic [PAIR_W-1:0] e0_block_base;

  // stage 1
  logic e1_valid_q;
  event_t e1_evt_q;
  // stage 1 needs only part of the settings
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_cfg_t e1_cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic e1_abort;
  logic e1_stale;
  logic e1_live;
  logic [SLOT_IDX_W-1:0] e1_slot_idx;
  logic [SLOT_W-1:0] slot_rdata;
  logic fwd_valid_q;
  logic [SLOT_IDX_W-1:0] fwd_idx_q;
  slot_t fwd_slot_q;
  slot_t base_slot;
  slot_t new_slot;
  logic slot_write;
  logic slot_free;
  logic load_event;
  logic wb_event;
  block_t e1_block;
  block_t e1_own;
  block_t e1_kept_first;
  count_t seg_pairs;
  count_t seg_half;
  count_t count_left;
  count_t wb_left;

  // block stages of a segment
  block_t half_bit;
  block_t block_diff;
  logic [2:0] diff_top;
  logic block_own;
  logic block_other;
  logic [3:0] kept_steps;
  stage_t stage_here;
  stage_t stage_step;
  stage_t stage_flip[2**3];
  stage_t stage_two;
  stage_t stage_partner;
  stage_t stage_pred;
  logic [2:0] partner_bit;
  logic fold_even;
  logic early_sends;
  stage_t gather_done;
  logic last_pair;

  // Queue room is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic load_evt_room;
  logic wb_evt_room;
  logic pair_evt_room;
  logic [$clog2(LOAD_DONE_DEPTH+1)-1:0] load_evt_fill;
  logic [$clog2(WB_DONE_DEPTH+1)-1:0] wb_evt_fill;
  logic [$clog2(PAIR_DONE_DEPTH+1)-1:0] pair_evt_fill;
  logic pair_overrun;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Event queues
  // ---------------------------------------------------------------------------

  // An event that finds every queue empty goes straight to stage 0, which
  // keeps the pair-done to post path short.
  assign queued_any = load_evt_valid || wb_evt_valid || pair_evt_valid;
  assign load_direct = !queued_any && dma_seq_load_done_valid;
  assign wb_direct = !queued_any && !dma_seq_load_done_valid && dma_seq_wb_done_valid;
  assign pair_direct = !queued_any && !dma_seq_load_done_valid && !dma_seq_wb_done_valid &&
      uxp_seq_pair_done_valid;

  erm_fifo #(
      .data_t(tagged_done_t),
      .DEPTH (LOAD_DONE_DEPTH)
  ) u_load_evt (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dma_seq_load_done_valid && !load_direct),
      .push_ready(load_evt_room),
      .push_data ('{done: dma_seq_load_done, inc: ctx_inc[dma_seq_load_done.ctx]}),
      .pop_valid (load_evt_valid),
      .pop_ready (load_evt_ready),
      .pop_data  (load_evt),
      .fill_count(load_evt_fill)
  );

  erm_fifo #(
      .data_t(tagged_done_t),
      .DEPTH (WB_DONE_DEPTH)
  ) u_wb_evt (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dma_seq_wb_done_valid && !wb_direct),
      .push_ready(wb_evt_room),
      .push_data ('{done: dma_seq_wb_done, inc: ctx_inc[dma_seq_wb_done.ctx]}),
      .pop_valid (wb_evt_valid),
      .pop_ready (wb_evt_ready),
      .pop_data  (wb_evt),
      .fill_count(wb_evt_fill)
  );

  erm_fifo #(
      .data_t(tagged_done_t),
      .DEPTH (PAIR_DONE_DEPTH)
  ) u_pair_evt (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(uxp_seq_pair_done_valid && !pair_direct),
      .push_ready(pair_evt_room),
      .push_data ('{done: uxp_seq_pair_done, inc: ctx_inc[uxp_seq_pair_done.ctx]}),
      .pop_valid (pair_evt_valid),
      .pop_ready (pair_evt_ready),
      .pop_data  (pair_evt),
      .fill_count(pair_evt_fill)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: one event per cycle, completions first
  // ---------------------------------------------------------------------------

  assign load_evt_ready = load_evt_valid;
  assign wb_evt_ready = !load_evt_valid && wb_evt_valid;
  assign pair_evt_ready = !load_evt_valid && !wb_evt_valid && pair_evt_valid;
  assign start_take = !queued_any && !dma_seq_load_done_valid && !dma_seq_wb_done_valid &&
      !uxp_seq_pair_done_valid && start_valid;

  always_comb begin
    e0_valid = 1'b1;
    e0_evt   = '0;
    if (load_evt_valid) begin
      e0_evt.kind  = EV_LOAD;
      e0_evt.inc   = load_evt.inc;
      e0_evt.ctx   = load_evt.done.ctx;
      e0_evt.chunk = chunk_t'(load_evt.done.pair);
    end else if (wb_evt_valid) begin
      e0_evt.kind  = EV_WB;
      e0_evt.inc   = wb_evt.inc;
      e0_evt.ctx   = wb_evt.done.ctx;
      e0_evt.chunk = chunk_t'(wb_evt.done.pair);
    end else if (pair_evt_valid) begin
      e0_evt.kind  = EV_PAIR;
      e0_evt.inc   = pair_evt.inc;
      e0_evt.ctx   = pair_evt.done.ctx;
      e0_evt.chunk = chunk_t'(pair_evt.done.pair);
    end else if (load_direct) begin
      e0_evt.kind  = EV_LOAD;
      e0_evt.inc   = ctx_inc[dma_seq_load_done.ctx];
      e0_evt.ctx   = dma_seq_load_done.ctx;
      e0_evt.chunk = chunk_t'(dma_seq_load_done.pair);
    end else if (wb_direct) begin
      e0_evt.kind  = EV_WB;
      e0_evt.inc   = ctx_inc[dma_seq_wb_done.ctx];
      e0_evt.ctx   = dma_seq_wb_done.ctx;
      e0_evt.chunk = chunk_t'(dma_seq_wb_done.pair);
    end else if (pair_direct) begin
      e0_evt.kind  = EV_PAIR;
      e0_evt.inc   = ctx_inc[uxp_seq_pair_done.ctx];
      e0_evt.ctx   = uxp_seq_pair_done.ctx;
      e0_evt.chunk = chunk_t'(uxp_seq_pair_done.pair);
    end else if (start_take) begin
      e0_evt.kind  = EV_START;
      e0_evt.inc   = ctx_inc[start_ctx];
      e0_evt.ctx   = start_ctx;
      e0_evt.chunk = start_chunk;
      e0_evt.base  = start_base;
      e0_evt.seg   = start_seg;
    end else begin
      e0_valid = 1'b0;
    end

    // Every chunk of a segment shares the slot of the segment's first chunk,
    // except in the trailing block once its single chunks have started.
    e0_block_base = e0_evt.chunk[PAIR_W-1:0] & ~ctx_cfg[e0_evt.ctx].seg_mask;
    e0_seg_ctx = ctx_cfg[e0_evt.ctx].segmented &&
        !(tail_started[e0_evt.ctx] && (e0_block_base == ctx_cfg[e0_evt.ctx].tail_block));
    if ((e0_evt.kind == EV_START) || !e0_seg_ctx) begin
      e0_evt.slot = e0_evt.chunk[PAIR_W-1:0];
    end else begin
      e0_evt.slot = e0_block_base;
    end
  end

  assign start_pending = e1_valid_q && (e1_evt_q.kind == EV_START);

  erm_ram_1r1w #(
      .WIDTH(SLOT_W),
      .DEPTH(N_CTX * N_PAIRS)
  ) u_slot_ram (
      .clk    (clk),
      .wr_en  (slot_write),
      .wr_addr(e1_slot_idx),
      .wr_data(new_slot),
      .rd_en  (e0_valid),
      .rd_addr({e0_evt.ctx, e0_evt.slot}),
      .rd_data(slot_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= e0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (e0_valid) begin
      e1_evt_q <= e0_evt;
      e1_cfg_q <= ctx_cfg[e0_evt.ctx];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: slot update
  // ---------------------------------------------------------------------------

  // A done event whose tag is not the slot's current one belongs to an
  // earlier life of the context and is dropped.
  assign e1_slot_idx = {e1_evt_q.ctx, e1_evt_q.slot};
  assign e1_abort = ctx_abort[e1_evt_q.ctx];
  assign e1_stale = (e1_evt_q.kind != EV_START) && (e1_evt_q.inc != ctx_inc[e1_evt_q.ctx]);
  assign e1_live = e1_valid_q && !e1_abort && !e1_stale;
  assign load_event = e1_live && (e1_evt_q.kind == EV_LOAD);
  assign wb_event = e1_live && (e1_evt_q.kind == EV_WB);

  // A pair or load event may post, so the work queues may hand it on directly.
  assign post_early = e1_valid_q && ((e1_evt_q.kind == EV_PAIR) || (e1_evt_q.kind == EV_LOAD));

  always_comb begin
    if (fwd_valid_q && (fwd_idx_q == e1_slot_idx)) begin
      base_slot = fwd_slot_q;
    end else begin
      base_slot = slot_t'(slot_rdata);
    end
  end

  // segment sizes: pairs of the fold, and of halving step 0
  assign seg_pairs = count_t'(e1_cfg_q.seg_mask) + 1'b1;
  assign seg_half = seg_pairs >> 1;
  assign e1_block = e1_evt_q.chunk[PAIR_W-1:0] & e1_cfg_q.seg_mask;
  assign e1_own = block_t'(e1_cfg_q.survivor) & e1_cfg_q.seg_mask;
  assign e1_kept_first = e1_own & block_t'(seg_half);
  assign count_left = base_slot.count - 1'b1;
  assign wb_left = base_slot.wb_open - 1'b1;
  assign fold_even = e1_cfg_q.fold_even;
  assign early_sends = e1_cfg_q.early_sends;

  // Where a block stands. A block of the kept half is combined at halving
  // steps 0 to kept_steps - 1, sent at step kept_steps and stored at allgather
  // step diff_top, where diff_top is its highest bit that differs from the own
  // block. The own block is combined at every halving step.
  assign half_bit = block_t'(seg_half);
  assign block_diff = e1_block ^ e1_own;
  assign block_own = (block_diff == '0);
  assign block_other = (block_diff & half_bit) != '0;

  always_comb begin
    diff_top = '0;
    for (int b = 0; b < BLOCK_W; b++) begin
      if (block_diff[b]) begin
        diff_top = 3'(b);
      end
    end
  end

  assign kept_steps = block_own ? e1_cfg_q.steps : (e1_cfg_q.steps - 4'd1 - 4'(diff_top));

  // Stages of this block and of the blocks one or two bits away. Every
  // partner of a release check is among them, so no index depends on the
  // slot data.
  assign stage_here = base_slot.stage[e1_block];
  assign stage_step = stage_here - stage_t'(fold_even);
  assign stage_two  = base_slot.stage[e1_block^half_bit^(half_bit>>1)];

  // a partner index past the segment reads as a block that saw no event
  for (genvar b = 0; b < 2 ** 3; b++) begin : g_flip
    if (b < BLOCK_W) begin : g_block
      assign stage_flip[b] = base_slot.stage[e1_block^(block_t'(1)<<b)];
    end else begin : g_none
      assign stage_flip[b] = '0;
    end
  end

  // halving partner of the next step, and the block whose store precedes an
  // early send's last allgather pair
  assign partner_bit = 3'(e1_cfg_q.steps - 4'd2 - 4'(stage_step));
  assign stage_partner = stage_flip[partner_bit];
  assign stage_pred = (block_diff & (half_bit >> 1)) != '0 ? stage_flip[3'(e1_cfg_q.steps-4'd1)] :
      stage_two;

  assign pair_overrun = e1_live && (e1_evt_q.kind == EV_PAIR) && base_slot.seg &&
      ((base_slot.phase != PH_SEG) || (stage_here == '1));

  // The segment counts the pairs of its last step down: the last allgather
  // step, or post-fold on a fold survivor.
  assign gather_done = stage_t'(fold_even) + stage_t'(early_sends);

  always_comb begin
    if (!fold_even) begin
      last_pair = block_other && (stage_here == gather_done);
    end else if (block_other) begin
      last_pair = (stage_here == (gather_done + 1'b1));
    end else if (block_own) begin
      last_pair = (4'(stage_step) == kept_steps);
    end else begin
      last_pair = (4'(stage_step) == (kept_steps + 4'd1));
    end
  end

  always_comb begin
    logic last_ready;
    logic twin_ready;
    new_slot = base_slot;
    slot_write = 1'b0;
    slot_free = 1'b0;
    post_push = 1'b0;
    post_item = '0;
    post_item.pair.ctx = e1_evt_q.ctx;
    post_item.first = base_slot.chunk;
    post_item.base = base_slot.base;
    post_item.index = e1_block;
    load_push = 1'b0;
    load_item = '{ctx: e1_evt_q.ctx, chunk: base_slot.chunk, buffer: '0, count: count_t'(1)};
    wb_push = 1'b0;
    wb_item = '{ctx: e1_evt_q.ctx, chunk: base_slot.chunk, buffer: '0};
    last_ready = 1'b0;
    twin_ready = 1'b0;

    if (e1_live) begin
      unique case (e1_evt_q.kind)
        EV_START: begin
          slot_write = 1'b1;
          new_slot = '{
              chunk: e1_evt_q.chunk,
              base: e1_evt_q.base,
              seg: e1_evt_q.seg,
              phase: PH_LOAD,
              step: '0,
              cur: 1'b0,
              wb_open: '0,
              pf_open: 1'b0,
              count: '0,
              stage: '0
          };
          load_item.chunk = e1_evt_q.chunk;
          load_item.buffer = e1_evt_q.base;
          if (e1_evt_q.seg) begin
            // A fold survivor loads the whole segment, any other survivor its
            // kept half, and sends the other half from host at once when its
            // step-0 partner is no fold survivor either.
            load_push = 1'b1;
            new_slot.phase = PH_SEG;
            post_item.first = e1_evt_q.chunk;
            post_item.base = e1_evt_q.base;
            if (fold_even) begin
              new_slot.count = seg_pairs;
            end else begin
              new_slot.count = seg_half;
              load_item.chunk = e1_evt_q.chunk | chunk_t'(e1_kept_first);
              post_push = early_sends;
              post_item.walk = WALK_EARLY;
            end
            load_item.count = new_slot.count;
          end else if (e1_cfg_q.copy) begin
            if (e1_cfg_q.barrier) begin
              slot_free = 1'b1;
            end else begin
              load_push = 1'b1;
            end
          end else if (e1_cfg_q.fold_odd) begin
            new_slot.phase = PH_HOST;
            post_push = 1'b1;
            post_item.pair = odd_pair(e1_evt_q.ctx, e1_evt_q.chunk);
          end else if (e1_cfg_q.barrier) begin
            // nothing to load: the first buffer stands for the own contribution
            post_push = 1'b1;
            if (fold_even) begin
              new_slot.phase = PH_FOLD;
              post_item.pair =
                  fold_pair(e1_evt_q.ctx, e1_evt_q.chunk, e1_evt_q.base, e1_evt_q.base + 1'b1);
            end else begin
              new_slot.phase = PH_STEP;
              post_item.pair = step_pair(
                e1_evt_q.ctx,
                e1_cfg_q.survivor,
                e1_evt_q.chunk,
                e1_evt_q.base,
                '0,
                e1_cfg_q.steps,
                1'b0
              );
            end
          end else begin
            load_push = 1'b1;
          end
        end

        EV_LOAD: begin
          slot_write = 1'b1;
          post_push  = base_slot.seg || !e1_cfg_q.copy;
          if (base_slot.seg) begin
            // Each loaded chunk posts its fold, or its halving step-0 pair.
            // After early sends that pair is the receive alone.
            if (fold_even) begin
              post_item.pair = fold_pair(
                e1_evt_q.ctx,
                base_slot.chunk | chunk_t'(e1_block),
                block_buf(
                  fold_even, e1_cfg_q.seg_mask, base_slot.base, e1_block
                ),
                block_buf(
                  fold_even, e1_cfg_q.seg_mask, base_slot.base, e1_block)
              );
            end else begin
              post_item.pair = segment_pair(
                e1_evt_q.ctx,
                fold_even,
                e1_cfg_q.steps,
                e1_own,
                e1_cfg_q.seg_mask,
                WALK_HALVE,
                '0,
                base_slot.chunk,
                base_slot.base,
                e1_block
              );
              if (early_sends) begin
                post_item.pair.send_src = SRC_NONE;
              end
            end
          end else if (e1_cfg_q.copy) begin
            new_slot.phase = PH_FINAL;
            new_slot.wb_open = count_t'(1);
            wb_item.buffer = base_slot.base;
            wb_push = 1'b1;
          end else if (fold_even) begin
            new_slot.phase = PH_FOLD;
            post_item.pair =
                fold_pair(e1_evt_q.ctx, base_slot.chunk, base_slot.base, base_slot.base + 1'b1);
          end else begin
            new_slot.phase = PH_STEP;
            post_item.pair = step_pair(
              e1_evt_q.ctx,
              e1_cfg_q.survivor,
              base_slot.chunk,
              base_slot.base,
              '0,
              e1_cfg_q.steps,
              1'b0
            );
          end
        end

        EV_WB: begin
          slot_write = 1'b1;
          new_slot.wb_open = wb_left;
          if (base_slot.seg) begin
            slot_free = (base_slot.phase == PH_FINAL) && (wb_left == '0);
          end else begin
            slot_free = !base_slot.pf_open;
          end
        end

        EV_PAIR: begin
          slot_write = 1'b1;
          post_item.step = 3'(base_slot.step) + 1'b1;
          unique case (base_slot.phase)
            PH_HOST: begin
              slot_free = 1'b1;
            end
            PH_FOLD: begin
              new_slot.phase = PH_STEP;
              new_slot.cur = 1'b1;
              post_push = 1'b1;
              post_item.pair = step_pair(
                e1_evt_q.ctx,
                e1_cfg_q.survivor,
                base_slot.chunk,
                base_slot.base,
                '0,
                e1_cfg_q.steps,
                1'b1
              );
            end
            PH_STEP: begin
              new_slot.cur = !base_slot.cur;
              if ((base_slot.step + 1'b1) < e1_cfg_q.steps) begin
                new_slot.step = base_slot.step + 1'b1;
                post_push = 1'b1;
                post_item.pair = step_pair(
                  e1_evt_q.ctx,
                  e1_cfg_q.survivor,
                  base_slot.chunk,
                  base_slot.base,
                  base_slot.step + 1'b1,
                  e1_cfg_q.steps,
                  !base_slot.cur
                );
              end else begin
                new_slot.phase = PH_FINAL;
                wb_item.buffer = base_slot.base + buf_t'(!base_slot.cur);
                if (!e1_cfg_q.barrier) begin
                  new_slot.wb_open = count_t'(1);
                  wb_push = 1'b1;
                end
                if (fold_even) begin
                  new_slot.pf_open = 1'b1;
                  post_push = 1'b1;
                  post_item.pair = postfold_pair(e1_evt_q.ctx, base_slot.chunk,
                                                 base_slot.base + buf_t'(!base_slot.cur));
                end
                slot_free = e1_cfg_q.barrier && !fold_even;
              end
            end
            PH_FINAL: begin
              if (base_slot.seg) begin
                slot_write = 1'b0;
              end else begin
                new_slot.pf_open = 1'b0;
                slot_free = (base_slot.wb_open == '0);
              end
            end

            // Segments: the stage of the block says which pair is done.
            // Each check sees the stage of the other block of the next pair,
            // so of two events that finish a pair's inputs exactly the second
            // releases it.
            PH_SEG: begin
              new_slot.stage[e1_block] = stage_here + 1'b1;
              if (fold_even && (stage_here == '0)) begin
                // fold done: halving step 0 needs both folds of its pair
                post_item.walk = WALK_HALVE;
                post_item.step = '0;
                post_push = (stage_flip[3'(e1_cfg_q.steps-4'd1)] != '0);
              end else if (!block_other && (4'(stage_step) < kept_steps)) begin
                if ((4'(stage_step) + 4'd1) < e1_cfg_q.steps) begin
                  // halving step done: the next step needs its partner block too
                  post_item.walk = WALK_HALVE;
                  post_item.step = 3'(stage_step) + 1'b1;
                  post_push = (stage_partner == (stage_here + 1'b1));
                end else begin
                  // the own block is reduced: write it back and start the allgather
                  new_slot.wb_open = base_slot.wb_open + 1'b1;
                  wb_push = 1'b1;
                  wb_item.chunk = base_slot.chunk | chunk_t'(e1_own);
                  wb_item.buffer = block_buf(fold_even, e1_cfg_q.seg_mask, base_slot.base, e1_own);
                  post_item.walk = WALK_GATHER;
                  post_item.step = '0;
                  post_push = !early_sends || (e1_cfg_q.steps != 4'd1) || (stage_flip[0] != '0);
                end
              end else if (!block_other && !block_own && (4'(stage_step) == kept_steps)) begin
                // Allgather store done: write the block back and send it and
                // its pair's sent block at the next step. Before an early
                // send's last allgather pair, that send's own pair must be done.
                new_slot.wb_open = base_slot.wb_open + 1'b1;
                wb_push = 1'b1;
                wb_item.chunk = base_slot.chunk | chunk_t'(e1_block);
                wb_item.buffer = block_buf(fold_even, e1_cfg_q.seg_mask, base_slot.base, e1_block);
                post_item.walk = WALK_GATHER;
                post_item.step = diff_top + 1'b1;
                if (early_sends && ((4'(diff_top) + 4'd2) == e1_cfg_q.steps)) begin
                  last_ready = (stage_flip[3'(e1_cfg_q.steps-4'd1)] != '0);
                  twin_ready = (stage_two != '0);
                end else begin
                  last_ready = 1'b1;
                  twin_ready = 1'b1;
                end
                post_push = last_ready || twin_ready;
                post_item.index = last_ready ? e1_block : (e1_block ^ (block_t'(1) << diff_top));
                post_item.twin = (last_ready && twin_ready) ? (block_t'(1) << diff_top) : '0;
              end else if (block_other && early_sends && (stage_here == '0)) begin
                // early send done: its last allgather pair also waits for the store before it
                post_item.walk = WALK_GATHER;
                post_item.step = 3'(e1_cfg_q.steps - 4'd1);
                if (e1_cfg_q.steps == 4'd1) begin
                  post_push = (stage_flip[0] == stage_t'(1));
                end else begin
                  post_push = (stage_pred == stage_t'(2));
                end
              end else if (block_other && (stage_here == gather_done)) begin
                // last allgather step done: the fold survivor sends both blocks to its odd rank
                post_item.walk = WALK_POSTFOLD;
                post_item.step = '0;
                post_item.twin = half_bit;
                post_push = fold_even;
              end
              if (last_pair) begin
                new_slot.count = count_left;
                if (count_left == '0) begin
                  new_slot.phase = PH_FINAL;
                  slot_free = (base_slot.wb_open == '0);
                end
              end
            end
            default: begin
              slot_write = 1'b0;
            end
          endcase
        end

        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Unit release and open work
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [2:0] need_log;
    logic [2:0] len_log;
    buf_t base;
    block_t first;
    if (e1_evt_q.kind == EV_START) begin
      base  = e1_evt_q.base;
      first = e1_evt_q.chunk[PAIR_W-1:0];
    end else begin
      base  = base_slot.base;
      first = base_slot.chunk[PAIR_W-1:0];
    end
    if (base_slot.seg && (e1_evt_q.kind != EV_START)) begin
      need_log = e1_cfg_q.fold_even ? 3'(e1_cfg_q.steps) : 3'(e1_cfg_q.steps - 4'd1);
      len_log  = 3'(e1_cfg_q.steps);
    end else begin
      need_log = e1_cfg_q.one_buffer ? 3'd0 : 3'd1;
      len_log  = 3'd0;
    end
    free_buf_mask  = run_mask(need_log) << base;
    free_slot_mask = run_mask(len_log) << first;
  end

  assign free_valid = slot_free;
  assign free_ctx   = e1_evt_q.ctx;

  assign add_valid  = e1_valid_q;
  assign add_ctx    = e1_evt_q.ctx;
  assign add_amount = 7'(post_push) + (load_push ? 7'(load_item.count) : 7'd0) + 7'(wb_push);
  assign done_valid = load_event || wb_event;
  assign done_ctx   = e1_evt_q.ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
    end else begin
      fwd_valid_q <= slot_write;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_write) begin
      fwd_idx_q  <= e1_slot_idx;
      fwd_slot_q <= new_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_valid <= 1'b0;
      progress_ctx   <= '0;
    end else begin
      progress_valid <= e1_valid_q && !e1_stale && (e1_evt_q.kind != EV_START);
      progress_ctx   <= e1_evt_q.ctx;
    end
  end

endmodule
