// Pair scheduler: per-chunk state of every context and the work it releases
//
// Each chunk in flight owns a slot, indexed by context and the low five bits of
// its chunk number, and a buffer pair taken round-robin from the context's
// reservation. One event per cycle (load done, write-back done, pair done, or
// the start of a new chunk) reads the slot, advances it through load, fold,
// doubling steps and the final write-back or post-fold send, and pushes the
// next post, load or write-back into a work queue. New chunks start round-robin
// among contexts whose next buffer pair is free.
module erm_seq_sched
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // context set-up at admission
    input logic               admit_valid,
    input ctx_id_t            admit_ctx,
    input logic               admit_copy,
    input logic               admit_fold_odd,
    input logic               admit_fold_even,
    input logic               admit_barrier,
    input logic    [     3:0] admit_steps,
    input logic    [PAIR_W:0] admit_slots,
    input chunk_t             admit_last_chunk,

    // context control
    input  logic [N_CTX-1:0] ctx_run,
    input  logic [N_CTX-1:0] ctx_abort,
    output logic [N_CTX-1:0] ctx_done,
    output logic [N_CTX-1:0] ctx_quiet,

    // events
    input  logic          dma_seq_load_done_valid,
    input  erm_dma_done_t dma_seq_load_done,
    input  logic          dma_seq_wb_done_valid,
    input  erm_dma_done_t dma_seq_wb_done,
    input  logic          uxp_seq_pair_done_valid,
    input  erm_dma_done_t uxp_seq_pair_done,
    output logic          progress_valid,
    output ctx_id_t       progress_ctx,

    // work
    output logic                    post_valid,
    input  logic                    post_ready,
    output ctx_id_t                 post_ctx,
    output chunk_t                  post_chunk,
    output step_t                   post_send_step,
    output send_src_e               post_send_src,
    output logic       [PAIR_W-1:0] post_send_buf,
    output step_t                   post_recv_step,
    output recv_kind_e              post_recv_kind,
    output logic       [PAIR_W-1:0] post_operand_buf,
    output logic       [PAIR_W-1:0] post_result_buf,
    output logic                    load_valid,
    input  logic                    load_ready,
    output ctx_id_t                 load_ctx,
    output chunk_t                  load_chunk,
    output logic       [PAIR_W-1:0] load_buf,
    output logic                    wb_valid,
    input  logic                    wb_ready,
    output ctx_id_t                 wb_ctx,
    output chunk_t                  wb_chunk,
    output logic       [PAIR_W-1:0] wb_buf
);

  localparam int unsigned BUF_W = PAIR_W;
  localparam int unsigned N_BUF = N_PAIRS;
  localparam int unsigned SLOT_IDX_W = CTX_W + PAIR_W;
  localparam int unsigned INFLIGHT_W = PAIR_W + 1;
  localparam int unsigned PENDING_W = PAIR_W + 3;
  localparam int unsigned LOAD_DONE_DEPTH = 16;
  localparam int unsigned WB_DONE_DEPTH = 16;
  localparam int unsigned PAIR_DONE_DEPTH = 32;
  localparam int unsigned LOAD_DEPTH = 4;
  localparam int unsigned WORK_DEPTH = N_PAGES;

  typedef enum logic [2:0] {
    PH_LOAD,
    PH_FOLD,
    PH_STEP,
    PH_FINAL,
    PH_HOST
  } phase_e;

  typedef struct packed {
    chunk_t           chunk;
    logic [BUF_W-1:0] pair_base;
    phase_e           phase;
    logic [3:0]       step;
    logic             cur;
    logic             wb_open;
    logic             pf_open;
  } slot_t;

  typedef enum logic [1:0] {
    EV_LOAD,
    EV_WB,
    EV_PAIR,
    EV_START
  } event_e;

  typedef struct packed {
    event_e           kind;
    ctx_id_t          ctx;
    chunk_t           chunk;
    logic [BUF_W-1:0] pair_base;
  } event_t;

  typedef struct packed {
    ctx_id_t          ctx;
    chunk_t           chunk;
    step_t            send_step;
    send_src_e        send_src;
    logic [BUF_W-1:0] send_buf;
    step_t            recv_step;
    recv_kind_e       recv_kind;
    logic [BUF_W-1:0] operand_buf;
    logic [BUF_W-1:0] result_buf;
  } post_item_t;

  typedef struct packed {
    ctx_id_t          ctx;
    chunk_t           chunk;
    logic [BUF_W-1:0] buffer;
  } dma_item_t;

  localparam int unsigned SLOT_W = $bits(slot_t);
  localparam int unsigned POST_ITEM_W = $bits(post_item_t);
  localparam int unsigned DMA_ITEM_W = $bits(dma_item_t);

  // per-context static settings
  logic          [                    N_CTX-1:0] copy_q;
  logic          [                    N_CTX-1:0] fold_odd_q;
  logic          [                    N_CTX-1:0] fold_even_q;
  logic          [                    N_CTX-1:0] barrier_q;
  logic          [                          3:0] steps_q         [N_CTX];
  logic          [                     PAIR_W:0] slots_q         [N_CTX];
  chunk_t                                        last_chunk_q    [N_CTX];

  // per-context progress
  chunk_t                                        next_chunk_q    [N_CTX];
  logic          [                    N_CTX-1:0] all_started_q;
  logic          [                    BUF_W-1:0] next_pair_q     [N_CTX];
  logic          [                    N_BUF-1:0] pair_busy_q     [N_CTX];
  logic          [               INFLIGHT_W-1:0] inflight_q      [N_CTX];
  logic          [                PENDING_W-1:0] pending_q       [N_CTX];

  // event queues
  logic                                          load_evt_valid;
  logic                                          load_evt_ready;
  erm_dma_done_t                                 load_evt;
  logic                                          wb_evt_valid;
  logic                                          wb_evt_ready;
  erm_dma_done_t                                 wb_evt;
  logic                                          pair_evt_valid;
  logic                                          pair_evt_ready;
  erm_dma_done_t                                 pair_evt;

  // start arbitration
  logic          [                    N_CTX-1:0] start_req;
  // the arbiter's index output is used, not its one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [                    N_CTX-1:0] start_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_id_t                                       start_ctx;
  logic                                          start_gnt_valid;
  logic                                          start_take;
  logic                                          load_room;
  logic          [     $clog2(LOAD_DEPTH+1)-1:0] load_fill;

  // stage 0
  logic                                          e0_valid;
  event_t                                        e0_evt;
  logic          [               SLOT_IDX_W-1:0] e0_slot_idx;

  // stage 1
  logic                                          e1_valid_q;
  event_t                                        e1_evt_q;
  logic                                          e1_copy_q;
  logic                                          e1_fold_odd_q;
  logic                                          e1_fold_even_q;
  logic                                          e1_barrier_q;
  logic          [                          3:0] e1_steps_q;
  logic                                          e1_abort;
  logic          [               SLOT_IDX_W-1:0] e1_slot_idx;
  logic          [                   SLOT_W-1:0] slot_rdata;
  logic                                          fwd_valid_q;
  logic          [               SLOT_IDX_W-1:0] fwd_idx_q;
  slot_t                                         fwd_slot_q;
  slot_t                                         base_slot;
  slot_t                                         new_slot;
  logic                                          slot_write;
  logic                                          slot_free;
  logic          [                    BUF_W-1:0] free_pair;
  logic                                          post_push;
  post_item_t                                    post_item;
  logic                                          load_push;
  logic                                          wb_push;
  dma_item_t                                     dma_item;
  logic                                          done_event;
  logic          [                          1:0] push_count;

  // work queue heads
  logic                                          post_q_valid;
  logic                                          post_q_ready;
  logic          [              POST_ITEM_W-1:0] post_q_raw;
  post_item_t                                    post_q_item;
  logic                                          post_drop;
  logic                                          load_q_valid;
  logic                                          load_q_ready;
  dma_item_t                                     load_q_item;
  logic                                          load_drop;
  logic                                          wb_q_valid;
  logic                                          wb_q_ready;
  logic          [               DMA_ITEM_W-1:0] wb_q_raw;
  dma_item_t                                     wb_q_item;
  logic                                          wb_drop;

  // Queue room is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          load_evt_room;
  logic                                          wb_evt_room;
  logic                                          pair_evt_room;
  logic                                          load_q_room;
  logic                                          post_q_full;
  logic                                          wb_q_full;
  logic          [$clog2(LOAD_DONE_DEPTH+1)-1:0] load_evt_fill;
  logic          [  $clog2(WB_DONE_DEPTH+1)-1:0] wb_evt_fill;
  logic          [$clog2(PAIR_DONE_DEPTH+1)-1:0] pair_evt_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Event queues
  // ---------------------------------------------------------------------------

  erm_fifo #(
      .data_t(erm_dma_done_t),
      .DEPTH (LOAD_DONE_DEPTH)
  ) u_load_evt (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dma_seq_load_done_valid),
      .push_ready(load_evt_room),
      .push_data (dma_seq_load_done),
      .pop_valid (load_evt_valid),
      .pop_ready (load_evt_ready),
      .pop_data  (load_evt),
      .fill_count(load_evt_fill)
  );

  erm_fifo #(
      .data_t(erm_dma_done_t),
      .DEPTH (WB_DONE_DEPTH)
  ) u_wb_evt (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dma_seq_wb_done_valid),
      .push_ready(wb_evt_room),
      .push_data (dma_seq_wb_done),
      .pop_valid (wb_evt_valid),
      .pop_ready (wb_evt_ready),
      .pop_data  (wb_evt),
      .fill_count(wb_evt_fill)
  );

  erm_fifo #(
      .data_t(erm_dma_done_t),
      .DEPTH (PAIR_DONE_DEPTH)
  ) u_pair_evt (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(uxp_seq_pair_done_valid),
      .push_ready(pair_evt_room),
      .push_data (uxp_seq_pair_done),
      .pop_valid (pair_evt_valid),
      .pop_ready (pair_evt_ready),
      .pop_data  (pair_evt),
      .fill_count(pair_evt_fill)
  );

  // ---------------------------------------------------------------------------
  // Chunk starts
  // ---------------------------------------------------------------------------

  // A start pushes its load one cycle later, so room is kept for that one.
  assign load_room = (32'(load_fill) + 32'(e1_valid_q && (e1_evt_q.kind == EV_START))) <
      (LOAD_DEPTH - 1);

  for (genvar c = 0; c < N_CTX; c++) begin : g_start_req
    assign start_req[c] = ctx_run[c] && !ctx_abort[c] && !all_started_q[c] &&
        !pair_busy_q[c][next_pair_q[c]] && load_room;
  end

  erm_rr_arb #(
      .N(N_CTX)
  ) u_start_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (start_req),
      .gnt_accept(start_take),
      .gnt       (start_gnt),
      .gnt_idx   (start_ctx),
      .gnt_valid (start_gnt_valid)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: one event per cycle, completions first
  // ---------------------------------------------------------------------------

  assign load_evt_ready = load_evt_valid;
  assign wb_evt_ready = !load_evt_valid && wb_evt_valid;
  assign pair_evt_ready = !load_evt_valid && !wb_evt_valid && pair_evt_valid;
  assign start_take = !load_evt_valid && !wb_evt_valid && !pair_evt_valid && start_gnt_valid;

  always_comb begin
    e0_valid = 1'b1;
    e0_evt   = '0;
    if (load_evt_valid) begin
      e0_evt.kind  = EV_LOAD;
      e0_evt.ctx   = load_evt.ctx;
      e0_evt.chunk = chunk_t'(load_evt.pair);
    end else if (wb_evt_valid) begin
      e0_evt.kind  = EV_WB;
      e0_evt.ctx   = wb_evt.ctx;
      e0_evt.chunk = chunk_t'(wb_evt.pair);
    end else if (pair_evt_valid) begin
      e0_evt.kind  = EV_PAIR;
      e0_evt.ctx   = pair_evt.ctx;
      e0_evt.chunk = chunk_t'(pair_evt.pair);
    end else if (start_gnt_valid) begin
      e0_evt.kind = EV_START;
      e0_evt.ctx = start_ctx;
      e0_evt.chunk = next_chunk_q[start_ctx];
      e0_evt.pair_base = next_pair_q[start_ctx];
    end else begin
      e0_valid = 1'b0;
    end
  end

  assign e0_slot_idx = {e0_evt.ctx, e0_evt.chunk[PAIR_W-1:0]};

  erm_ram_1r1w #(
      .WIDTH(SLOT_W),
      .DEPTH(N_CTX * N_PAIRS)
  ) u_slot_ram (
      .clk    (clk),
      .wr_en  (slot_write),
      .wr_addr(e1_slot_idx),
      .wr_data(new_slot),
      .rd_en  (e0_valid),
      .rd_addr(e0_slot_idx),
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
      e1_evt_q       <= e0_evt;
      e1_copy_q      <= copy_q[e0_evt.ctx];
      e1_fold_odd_q  <= fold_odd_q[e0_evt.ctx];
      e1_fold_even_q <= fold_even_q[e0_evt.ctx];
      e1_barrier_q   <= barrier_q[e0_evt.ctx];
      e1_steps_q     <= steps_q[e0_evt.ctx];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: slot update
  // ---------------------------------------------------------------------------

  assign e1_slot_idx = {e1_evt_q.ctx, e1_evt_q.chunk[PAIR_W-1:0]};
  assign e1_abort = ctx_abort[e1_evt_q.ctx];

  always_comb begin
    if (fwd_valid_q && (fwd_idx_q == e1_slot_idx)) begin
      base_slot = fwd_slot_q;
    end else begin
      base_slot = slot_t'(slot_rdata);
    end
  end

  // post of doubling step k from the partial in buffer cur
  function automatic post_item_t step_post(ctx_id_t ctx, chunk_t chunk, logic [BUF_W-2:0] pair_base,
                                           logic [3:0] step, logic cur);
    post_item_t item;
    item = '0;
    item.ctx = ctx;
    item.chunk = chunk;
    item.send_step = STEP_DOUBLING_BASE + step_t'(step);
    item.send_src = SRC_SCRATCH;
    item.send_buf = {pair_base, cur};
    item.recv_step = STEP_DOUBLING_BASE + step_t'(step);
    item.recv_kind = RCV_COMBINE;
    item.operand_buf = {pair_base, cur};
    item.result_buf = {pair_base, !cur};
    return item;
  endfunction

  // fold receive of the even rank: own chunk in the first buffer, sum in the second
  function automatic post_item_t fold_post(ctx_id_t ctx, chunk_t chunk,
                                           logic [BUF_W-2:0] pair_base);
    post_item_t item;
    item = '0;
    item.ctx = ctx;
    item.chunk = chunk;
    item.send_src = SRC_NONE;
    item.recv_step = STEP_FOLD;
    item.recv_kind = RCV_COMBINE;
    item.operand_buf = {pair_base, 1'b0};
    item.result_buf = {pair_base, 1'b1};
    return item;
  endfunction

  always_comb begin
    new_slot = base_slot;
    slot_write = 1'b0;
    slot_free = 1'b0;
    post_push = 1'b0;
    post_item = '0;
    load_push = 1'b0;
    wb_push = 1'b0;
    dma_item = '{ctx: e1_evt_q.ctx, chunk: base_slot.chunk, buffer: '0};
    done_event = e1_valid_q && ((e1_evt_q.kind == EV_LOAD) || (e1_evt_q.kind == EV_WB));

    if (e1_valid_q && !e1_abort) begin
      unique case (e1_evt_q.kind)
        EV_START: begin
          slot_write = 1'b1;
          new_slot = '{
              chunk: e1_evt_q.chunk,
              pair_base: e1_evt_q.pair_base,
              phase: PH_LOAD,
              step: '0,
              cur: 1'b0,
              wb_open: 1'b0,
              pf_open: 1'b0
          };
          dma_item.chunk = e1_evt_q.chunk;
          if (e1_copy_q) begin
            dma_item.buffer = e1_evt_q.pair_base;
            if (e1_barrier_q) begin
              slot_free = 1'b1;
            end else begin
              load_push = 1'b1;
            end
          end else if (e1_fold_odd_q) begin
            // the odd rank streams its input from host and takes the result
            // straight to its destination
            new_slot.phase = PH_HOST;
            post_push = 1'b1;
            post_item = '{
                ctx: e1_evt_q.ctx,
                chunk: e1_evt_q.chunk,
                send_step: STEP_FOLD,
                send_src: SRC_HOST,
                send_buf: '0,
                recv_step: STEP_POSTFOLD,
                recv_kind: RCV_HOST,
                operand_buf: '0,
                result_buf: '0
            };
          end else if (e1_barrier_q) begin
            post_push = 1'b1;
            if (e1_fold_even_q) begin
              new_slot.phase = PH_FOLD;
              post_item = fold_post(e1_evt_q.ctx, e1_evt_q.chunk, e1_evt_q.pair_base[BUF_W-2:0]);
            end else begin
              new_slot.phase = PH_STEP;
              post_item =
                  step_post(e1_evt_q.ctx, e1_evt_q.chunk, e1_evt_q.pair_base[BUF_W-2:0], '0, 1'b0);
            end
          end else begin
            dma_item.buffer = {e1_evt_q.pair_base[BUF_W-2:0], 1'b0};
            load_push = 1'b1;
          end
        end

        EV_LOAD: begin
          slot_write = 1'b1;
          if (e1_copy_q) begin
            new_slot.phase = PH_FINAL;
            new_slot.wb_open = 1'b1;
            dma_item.buffer = base_slot.pair_base;
            wb_push = 1'b1;
          end else if (e1_fold_even_q) begin
            // the loaded chunk is the left operand of the fold combine
            new_slot.phase = PH_FOLD;
            post_push = 1'b1;
            post_item = fold_post(e1_evt_q.ctx, base_slot.chunk, base_slot.pair_base[BUF_W-2:0]);
          end else begin
            new_slot.phase = PH_STEP;
            post_push = 1'b1;
            post_item =
                step_post(e1_evt_q.ctx, base_slot.chunk, base_slot.pair_base[BUF_W-2:0], '0, 1'b0);
          end
        end

        EV_WB: begin
          slot_write = 1'b1;
          new_slot.wb_open = 1'b0;
          slot_free = !base_slot.pf_open;
        end

        EV_PAIR: begin
          slot_write = 1'b1;
          unique case (base_slot.phase)
            PH_HOST: begin
              slot_free = 1'b1;
            end
            PH_FOLD: begin
              new_slot.phase = PH_STEP;
              new_slot.cur = 1'b1;
              post_push = 1'b1;
              post_item = step_post(e1_evt_q.ctx, base_slot.chunk, base_slot.pair_base[BUF_W-2:0],
                                    '0, 1'b1);
            end
            PH_STEP: begin
              new_slot.cur = !base_slot.cur;
              if ((base_slot.step + 1'b1) < e1_steps_q) begin
                new_slot.step = base_slot.step + 1'b1;
                post_push = 1'b1;
                post_item = step_post(
                  e1_evt_q.ctx,
                  base_slot.chunk,
                  base_slot.pair_base[BUF_W-2:0],
                  base_slot.step + 1'b1,
                  !base_slot.cur
                );
              end else begin
                new_slot.phase  = PH_FINAL;
                dma_item.buffer = {base_slot.pair_base[BUF_W-2:0], !base_slot.cur};
                if (!e1_barrier_q) begin
                  new_slot.wb_open = 1'b1;
                  wb_push = 1'b1;
                end
                if (e1_fold_even_q) begin
                  new_slot.pf_open = 1'b1;
                  post_push = 1'b1;
                  post_item = '{
                      ctx: e1_evt_q.ctx,
                      chunk: base_slot.chunk,
                      send_step: STEP_POSTFOLD,
                      send_src: SRC_SCRATCH,
                      send_buf: {base_slot.pair_base[BUF_W-2:0], !base_slot.cur},
                      recv_step: '0,
                      recv_kind: RCV_NONE,
                      operand_buf: '0,
                      result_buf: '0
                  };
                end
                slot_free = e1_barrier_q && !e1_fold_even_q;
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

  assign push_count = 2'(post_push) + 2'(load_push) + 2'(wb_push);
  assign free_pair  = (e1_evt_q.kind == EV_START) ? e1_evt_q.pair_base : base_slot.pair_base;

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
      progress_valid <= e1_valid_q && (e1_evt_q.kind != EV_START);
      progress_ctx   <= e1_evt_q.ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Work queues
  // ---------------------------------------------------------------------------

  erm_seq_queue #(
      .WIDTH(POST_ITEM_W),
      .DEPTH(WORK_DEPTH)
  ) u_post_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(post_push),
      .push_data (post_item),
      .pop_valid (post_q_valid),
      .pop_ready (post_q_ready),
      .pop_data  (post_q_raw),
      .full      (post_q_full)
  );

  erm_fifo #(
      .data_t(dma_item_t),
      .DEPTH (LOAD_DEPTH)
  ) u_load_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(load_push),
      .push_ready(load_q_room),
      .push_data (dma_item),
      .pop_valid (load_q_valid),
      .pop_ready (load_q_ready),
      .pop_data  (load_q_item),
      .fill_count(load_fill)
  );

  erm_seq_queue #(
      .WIDTH(DMA_ITEM_W),
      .DEPTH(WORK_DEPTH)
  ) u_wb_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wb_push),
      .push_data (dma_item),
      .pop_valid (wb_q_valid),
      .pop_ready (wb_q_ready),
      .pop_data  (wb_q_raw),
      .full      (wb_q_full)
  );

  // Work of an aborting context is dropped at the queue head.
  assign post_q_item = post_item_t'(post_q_raw);
  assign wb_q_item = dma_item_t'(wb_q_raw);
  assign post_drop = post_q_valid && ctx_abort[post_q_item.ctx];
  assign load_drop = load_q_valid && ctx_abort[load_q_item.ctx];
  assign wb_drop = wb_q_valid && ctx_abort[wb_q_item.ctx];
  assign post_q_ready = post_drop || post_ready;
  assign load_q_ready = load_drop || load_ready;
  assign wb_q_ready = wb_drop || wb_ready;

  assign post_valid = post_q_valid && !post_drop;
  assign post_ctx = post_q_item.ctx;
  assign post_chunk = post_q_item.chunk;
  assign post_send_step = post_q_item.send_step;
  assign post_send_src = post_q_item.send_src;
  assign post_send_buf = post_q_item.send_buf;
  assign post_recv_step = post_q_item.recv_step;
  assign post_recv_kind = post_q_item.recv_kind;
  assign post_operand_buf = post_q_item.operand_buf;
  assign post_result_buf = post_q_item.result_buf;

  assign load_valid = load_q_valid && !load_drop;
  assign load_ctx = load_q_item.ctx;
  assign load_chunk = load_q_item.chunk;
  assign load_buf = load_q_item.buffer;

  assign wb_valid = wb_q_valid && !wb_drop;
  assign wb_ctx = wb_q_item.ctx;
  assign wb_chunk = wb_q_item.chunk;
  assign wb_buf = wb_q_item.buffer;

  // ---------------------------------------------------------------------------
  // Per-context counters
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    logic admit_here;
    logic start_here;
    logic free_here;
    logic [PENDING_W-1:0] pending_add;
    logic [PENDING_W-1:0] pending_sub;

    assign admit_here = admit_valid && (admit_ctx == ctx_id_t'(c));
    assign start_here = start_take && (start_ctx == ctx_id_t'(c));
    assign free_here = slot_free && (e1_evt_q.ctx == ctx_id_t'(c));
    assign pending_add = (e1_valid_q && (e1_evt_q.ctx == ctx_id_t'(c))) ?
        PENDING_W'(push_count) : '0;
    assign pending_sub = PENDING_W'(done_event && (e1_evt_q.ctx == ctx_id_t'(c))) +
        PENDING_W'(post_q_valid && post_q_ready && (post_q_item.ctx == ctx_id_t'(c))) +
        PENDING_W'(load_drop && (load_q_item.ctx == ctx_id_t'(c))) +
        PENDING_W'(wb_drop && (wb_q_item.ctx == ctx_id_t'(c)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copy_q[c]        <= 1'b0;
        fold_odd_q[c]    <= 1'b0;
        fold_even_q[c]   <= 1'b0;
        barrier_q[c]     <= 1'b0;
        steps_q[c]       <= '0;
        slots_q[c]       <= '0;
        last_chunk_q[c]  <= '0;
        next_chunk_q[c]  <= '0;
        all_started_q[c] <= 1'b1;
        next_pair_q[c]   <= '0;
        pair_busy_q[c]   <= '0;
        inflight_q[c]    <= '0;
        pending_q[c]     <= '0;
      end else if (admit_here) begin
        copy_q[c]        <= admit_copy;
        fold_odd_q[c]    <= admit_fold_odd;
        fold_even_q[c]   <= admit_fold_even;
        barrier_q[c]     <= admit_barrier;
        steps_q[c]       <= admit_steps;
        slots_q[c]       <= admit_slots;
        last_chunk_q[c]  <= admit_last_chunk;
        next_chunk_q[c]  <= '0;
        all_started_q[c] <= 1'b0;
        next_pair_q[c]   <= '0;
        pair_busy_q[c]   <= '0;
        inflight_q[c]    <= '0;
        pending_q[c]     <= '0;
      end else begin
        if (start_here) begin
          next_chunk_q[c] <= next_chunk_q[c] + 1'b1;
          all_started_q[c] <= (next_chunk_q[c] == last_chunk_q[c]);
          next_pair_q[c] <= (32'(next_pair_q[c]) + 1 == 32'(slots_q[c])) ? '0 :
              next_pair_q[c] + 1'b1;
        end
        for (int b = 0; b < N_BUF; b++) begin
          if (start_here && (next_pair_q[c] == BUF_W'(b))) begin
            pair_busy_q[c][b] <= 1'b1;
          end else if (free_here && (free_pair == BUF_W'(b))) begin
            pair_busy_q[c][b] <= 1'b0;
          end
        end
        if (start_here != free_here) begin
          inflight_q[c] <= start_here ? inflight_q[c] + 1'b1 : inflight_q[c] - 1'b1;
        end
        pending_q[c] <= pending_q[c] + pending_add - pending_sub;
      end
    end

    assign ctx_done[c]  = all_started_q[c] && (inflight_q[c] == '0) && (pending_q[c] == '0);
    assign ctx_quiet[c] = (pending_q[c] == '0);
  end

endmodule
