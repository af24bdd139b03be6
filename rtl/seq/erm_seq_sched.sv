// Pair scheduler: per-chunk state of every context and the work it releases
//
// Every chunk owns the slot of its low five bits. One event per cycle (load
// done, write-back done, pair done or a chunk start) reads the slot, advances
// it and pushes at most one post, one early send, one load and one write-back.
// A recursive-doubling chunk walks through load, fold, doubling steps and
// write-back or post-fold, and a halving-doubling chunk through load, fold,
// halving steps, allgather steps and post-fold. Each next pair is posted when
// the chunk's pair before it is done, so a chunk never waits for another.
module erm_seq_sched
  import erm_pkg::*;
  import erm_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // context state
    input logic     [N_CTX-1:0] ctx_abort,
    input ctx_cfg_t             ctx_cfg  [N_CTX],
    input inc_t                 ctx_inc  [N_CTX],

    // chunk starts
    input  logic    start_valid,
    output logic    start_take,
    input  ctx_id_t start_ctx,
    input  chunk_t  start_chunk,
    input  buf_t    start_base,
    input  logic    start_hd,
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

    // end of a chunk
    output logic                   free_valid,
    output ctx_id_t                free_ctx,
    output logic     [N_PAIRS-1:0] free_buf_mask,
    output pair_id_t               free_slot,

    // work
    output logic             post_early,
    output logic             post_push,
    output pair_item_t       post_item,
    output logic             early_push,
    output pair_item_t       early_item,
    output logic             load_push,
    output load_item_t       load_item,
    output logic             wb_push,
    output wb_item_t         wb_item,
    output logic             add_valid,
    output ctx_id_t          add_ctx,
    output logic       [2:0] add_amount,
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
    PH_HALVE,
    PH_GATHER,
    PH_FINAL,
    PH_HOST
  } phase_e;

  typedef struct packed {
    chunk_t     chunk;
    buf_t       base;
    logic       hd;
    phase_e     phase;
    logic [3:0] step;
    logic       cur;
    logic       wb_open;
    logic       pf_open;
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
    event_e  kind;
    inc_t    inc;
    ctx_id_t ctx;
    chunk_t  chunk;
    buf_t    base;
    logic    hd;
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
  logic fold_even;
  logic step_last;
  logic wide;
  chunk_t e1_chunk;
  buf_t e1_base;

  // halving-doubling ranges
  block_t own;
  block_t half;
  lines_t kept_line;
  lines_t half_lines;
  logic next_gather;
  logic [3:0] next_step;
  pair_item_t hd_next;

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
      e0_evt.hd    = start_hd;
    end else begin
      e0_valid = 1'b0;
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
      .rd_addr({e0_evt.ctx, e0_evt.chunk[PAIR_W-1:0]}),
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
  assign e1_slot_idx = {e1_evt_q.ctx, e1_evt_q.chunk[PAIR_W-1:0]};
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

  assign fold_even = e1_cfg_q.fold_even;
  assign step_last = (base_slot.step + 1'b1) == e1_cfg_q.steps;

  // the trailing chunk of a halving-doubling context may take two units per buffer
  assign wide = e1_cfg_q.halving && e1_cfg_q.tail_wide;

  // a start names its chunk and buffer, any other event finds them in the slot
  assign e1_chunk = (e1_evt_q.kind == EV_START) ? e1_evt_q.chunk : base_slot.chunk;
  assign e1_base = (e1_evt_q.kind == EV_START) ? e1_evt_q.base : base_slot.base;

  // The survivor that does not fold keeps the half of the chunk that holds its
  // own block, and loads and writes back only that half.
  assign own = block_t'(e1_cfg_q.survivor) & ((block_t'(1) << e1_cfg_q.steps) - 1'b1);
  assign half = block_t'(1) << (e1_cfg_q.steps - 4'd1);
  assign kept_line = lines_t'((own & half) << e1_cfg_q.block_log);
  assign half_lines = lines_t'(half << e1_cfg_q.block_log);

  // Next halving-doubling pair of the chunk. The start and the load open
  // halving step 0, and the fold survivor's fold done does too.
  always_comb begin
    next_gather = 1'b0;
    next_step   = '0;
    if ((e1_evt_q.kind == EV_PAIR) && (base_slot.phase == PH_HALVE)) begin
      next_gather = step_last;
      next_step   = step_last ? '0 : (base_slot.step + 1'b1);
    end else if ((e1_evt_q.kind == EV_PAIR) && (base_slot.phase == PH_GATHER)) begin
      next_gather = 1'b1;
      next_step   = base_slot.step + 1'b1;
    end
  end

  assign hd_next = hd_pair(
      e1_evt_q.ctx,
      e1_chunk,
      e1_base,
      fold_even,
      e1_cfg_q.early_sends,
      own,
      e1_cfg_q.steps,
      e1_cfg_q.block_log,
      next_gather,
      next_step
  );

  // the early send gives up the other half from host and belongs to no pair
  always_comb begin
    early_item = hd_next;
    early_item.send_src = SRC_HOST;
    early_item.send_early = 1'b1;
    early_item.recv_kind = RCV_NONE;
    early_item.early_done = 1'b0;
  end

  assign pair_overrun = e1_live && (e1_evt_q.kind == EV_PAIR) &&
      ((base_slot.phase == PH_LOAD) || ((base_slot.phase == PH_FINAL) && !base_slot.pf_open));

  always_comb begin
    new_slot = base_slot;
    slot_write = 1'b0;
    slot_free = 1'b0;
    post_push = 1'b0;
    post_item = hd_next;
    early_push = 1'b0;
    load_push = 1'b0;
    load_item = '{ctx: e1_evt_q.ctx, chunk: e1_chunk, buffer: e1_base, line: '0, lines: '0};
    wb_push = 1'b0;
    wb_item = '{ctx: e1_evt_q.ctx, chunk: e1_chunk, buffer: e1_base, line: '0, lines: '0};
    if (!fold_even) begin
      load_item.line  = kept_line;
      load_item.lines = half_lines;
      wb_item.line    = kept_line;
      wb_item.lines   = half_lines;
    end

    if (e1_live) begin
      unique case (e1_evt_q.kind)
        EV_START: begin
          slot_write = 1'b1;
          new_slot = '{
              chunk: e1_evt_q.chunk,
              base: e1_evt_q.base,
              hd: e1_evt_q.hd,
              phase: PH_LOAD,
              step: '0,
              cur: 1'b0,
              wb_open: 1'b0,
              pf_open: 1'b0
          };
          if (e1_evt_q.hd) begin
            // load the kept half, or the whole chunk on a fold survivor, and
            // send the other half at once when the step-0 partner is no fold
            // survivor either
            load_push  = 1'b1;
            early_push = e1_cfg_q.early_sends;
          end else begin
            load_item.line  = '0;
            load_item.lines = '0;
            if (e1_cfg_q.copy) begin
              if (e1_cfg_q.barrier) begin
                slot_free = 1'b1;
              end else begin
                load_push = 1'b1;
              end
            end else if (e1_cfg_q.fold_odd) begin
              new_slot.phase = PH_HOST;
              post_push = 1'b1;
              post_item = odd_pair(e1_evt_q.ctx, e1_evt_q.chunk);
            end else if (e1_cfg_q.barrier) begin
              // nothing to load: the first buffer stands for the own contribution
              post_push = 1'b1;
              if (fold_even) begin
                new_slot.phase = PH_FOLD;
                post_item =
                    fold_pair(e1_evt_q.ctx, e1_evt_q.chunk, e1_evt_q.base, e1_evt_q.base + 1'b1);
              end else begin
                new_slot.phase = PH_STEP;
                post_item = step_pair(
                  e1_evt_q.ctx,
                  e1_cfg_q.survivor,
                  e1_evt_q.chunk,
                  e1_evt_q.base,
                  1'b0,
                  '0,
                  e1_cfg_q.steps,
                  1'b0
                );
              end
            end else begin
              load_push = 1'b1;
            end
          end
        end

        EV_LOAD: begin
          slot_write = 1'b1;
          post_push  = !e1_cfg_q.copy;
          if (base_slot.hd) begin
            // the fold combines in place, and halving step 0 follows it
            if (fold_even) begin
              new_slot.phase = PH_FOLD;
              post_item = fold_pair(e1_evt_q.ctx, base_slot.chunk, base_slot.base, base_slot.base);
            end else begin
              new_slot.phase = PH_HALVE;
            end
          end else if (e1_cfg_q.copy) begin
            new_slot.phase = PH_FINAL;
            new_slot.wb_open = 1'b1;
            wb_item.line = '0;
            wb_item.lines = '0;
            wb_push = 1'b1;
          end else if (fold_even) begin
            new_slot.phase = PH_FOLD;
            post_item = fold_pair(
              e1_evt_q.ctx,
              base_slot.chunk,
              base_slot.base,
              base_slot.base + (wide ? buf_t'(2) : buf_t'(1))
            );
          end else begin
            new_slot.phase = PH_STEP;
            post_item = step_pair(
              e1_evt_q.ctx,
              e1_cfg_q.survivor,
              base_slot.chunk,
              base_slot.base,
              wide,
              '0,
              e1_cfg_q.steps,
              1'b0
            );
          end
        end

        EV_WB: begin
          slot_write = 1'b1;
          new_slot.wb_open = 1'b0;
          slot_free = (base_slot.phase == PH_FINAL) && !base_slot.pf_open;
        end

        EV_PAIR: begin
          slot_write = 1'b1;
          unique case (base_slot.phase)
            PH_HOST: begin
              slot_free = 1'b1;
            end
            PH_FOLD: begin
              post_push = 1'b1;
              if (base_slot.hd) begin
                new_slot.phase = PH_HALVE;
              end else begin
                new_slot.phase = PH_STEP;
                new_slot.cur = 1'b1;
                post_item = step_pair(
                  e1_evt_q.ctx,
                  e1_cfg_q.survivor,
                  base_slot.chunk,
                  base_slot.base,
                  wide,
                  '0,
                  e1_cfg_q.steps,
                  1'b1
                );
              end
            end
            PH_STEP: begin
              new_slot.cur = !base_slot.cur;
              if (!step_last) begin
                new_slot.step = base_slot.step + 1'b1;
                post_push = 1'b1;
                post_item = step_pair(
                  e1_evt_q.ctx,
                  e1_cfg_q.survivor,
                  base_slot.chunk,
                  base_slot.base,
                  wide,
                  base_slot.step + 1'b1,
                  e1_cfg_q.steps,
                  !base_slot.cur
                );
              end else begin
                new_slot.phase = PH_FINAL;
                wb_item.buffer = base_slot.base +
                    (base_slot.cur ? buf_t'(0) : (wide ? buf_t'(2) : buf_t'(1)));
                wb_item.line = '0;
                wb_item.lines = '0;
                if (!e1_cfg_q.barrier) begin
                  new_slot.wb_open = 1'b1;
                  wb_push = 1'b1;
                end
                if (fold_even) begin
                  new_slot.pf_open = 1'b1;
                  post_push = 1'b1;
                  post_item = postfold_pair(e1_evt_q.ctx, base_slot.chunk, wb_item.buffer);
                end
                slot_free = e1_cfg_q.barrier && !fold_even;
              end
            end

            // Halving, then allgather. The kept half is complete once the
            // second-to-last allgather step is done, so its write-back runs
            // beside the last step, which only reads it.
            PH_HALVE: begin
              post_push = 1'b1;
              if (!step_last) begin
                new_slot.step = base_slot.step + 1'b1;
              end else begin
                new_slot.phase = PH_GATHER;
                new_slot.step  = '0;
                if ((e1_cfg_q.steps == 4'd1) && !fold_even) begin
                  new_slot.wb_open = 1'b1;
                  wb_push = 1'b1;
                end
              end
            end
            PH_GATHER: begin
              if (!step_last) begin
                new_slot.step = base_slot.step + 1'b1;
                post_push = 1'b1;
                if (((base_slot.step + 4'd2) == e1_cfg_q.steps) && !fold_even) begin
                  new_slot.wb_open = 1'b1;
                  wb_push = 1'b1;
                end
              end else begin
                // A fold survivor now holds the whole final chunk and sends it to
                // its odd rank in one packet.
                new_slot.phase = PH_FINAL;
                if (fold_even) begin
                  new_slot.pf_open = 1'b1;
                  new_slot.wb_open = 1'b1;
                  post_push = 1'b1;
                  post_item = postfold_pair(e1_evt_q.ctx, base_slot.chunk, base_slot.base);
                  wb_push = 1'b1;
                end else begin
                  slot_free = !base_slot.wb_open;
                end
              end
            end
            PH_FINAL: begin
              new_slot.pf_open = 1'b0;
              slot_free = !base_slot.wb_open;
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
  // Chunk release and open work
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [1:0] need_log;
    logic hd;
    hd = (e1_evt_q.kind == EV_START) ? e1_evt_q.hd : base_slot.hd;
    if (hd || e1_cfg_q.one_buffer) begin
      need_log = 2'd0;
    end else begin
      need_log = wide ? 2'd2 : 2'd1;
    end
    free_buf_mask = run_mask(need_log) << e1_base;
  end

  assign free_valid = slot_free;
  assign free_ctx = e1_evt_q.ctx;
  assign free_slot = e1_chunk[PAIR_W-1:0];

  assign add_valid = e1_valid_q;
  assign add_ctx = e1_evt_q.ctx;
  assign add_amount = 3'(post_push) + 3'(early_push) + 3'(load_push) + 3'(wb_push);
  assign done_valid = load_event || wb_event;
  assign done_ctx = e1_evt_q.ctx;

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
