// Chunk starts of the pair scheduler: per-context settings, buffer ring and open work
//
// Every chunk takes the slot of its low five bits and a run of buffers at the
// head of its context's ring: one for a halving-doubling chunk, two for a
// recursive-doubling chunk, and four half-chunk buffers for a trailing chunk
// above C / 2. A chunk starts only when its slot and its run are free, so slots
// never alias and a late chunk never overwrites live data. The start check is
// registered and one context is granted per cycle. Open work is counted per
// context in two parts: items in the sequencer's own queues, and loads and
// write-backs handed to the DMA engine.
module erm_seq_start
  import erm_pkg::*;
  import erm_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // context set-up at admission
    input logic          admit_valid,
    input ctx_id_t       admit_ctx,
    input logic          admit_copy,
    input logic          admit_fold_odd,
    input logic          admit_fold_even,
    input logic          admit_barrier,
    input logic          admit_halving,
    input logic          admit_tail,
    input logic          admit_tail_wide,
    input logic    [3:0] admit_steps,
    input logic    [2:0] admit_block_log,
    input count_t        admit_buffers,
    input count_t        admit_hd_window,
    input chunk_t        admit_last_chunk,
    input rank_t         admit_survivor,
    input logic          admit_early_sends,

    // context control
    input  logic     [N_CTX-1:0] ctx_run,
    input  logic     [N_CTX-1:0] ctx_abort,
    output logic     [N_CTX-1:0] ctx_done,
    output logic     [N_CTX-1:0] ctx_quiet,
    output ctx_cfg_t             ctx_cfg  [N_CTX],

    // start grant
    input  logic    load_room,
    output logic    start_valid,
    input  logic    start_take,
    output ctx_id_t start_ctx,
    output chunk_t  start_chunk,
    output buf_t    start_base,
    output logic    start_hd,

    // end of a unit
    input logic                   free_valid,
    input ctx_id_t                free_ctx,
    input logic     [N_PAIRS-1:0] free_buf_mask,
    input pair_id_t               free_slot,

    // open work
    input logic               add_valid,
    input ctx_id_t            add_ctx,
    input logic    [     2:0] add_amount,
    input logic               done_valid,
    input ctx_id_t            done_ctx,
    input logic               post_retire_valid,
    input ctx_id_t            post_retire_ctx,
    input logic               early_retire_valid,
    input ctx_id_t            early_retire_ctx,
    input logic               early_drop_valid,
    input ctx_id_t            early_drop_ctx,
    input logic    [PAGE_W:0] early_drop_count,
    input logic               load_issue_valid,
    input ctx_id_t            load_issue_ctx,
    input logic               wb_issue_valid,
    input ctx_id_t            wb_issue_ctx,
    input logic               load_drop_valid,
    input ctx_id_t            load_drop_ctx,
    input logic    [PAGE_W:0] load_drop_count,
    input logic               wb_drop_valid,
    input ctx_id_t            wb_drop_ctx,
    input logic    [PAGE_W:0] wb_drop_count
);

  localparam int unsigned INFLIGHT_W = PAIR_W + 1;
  localparam int unsigned PENDING_W = PAIR_W + 4;
  localparam int unsigned ISSUED_W = PAGE_W + 1;
  localparam int unsigned LOG_W = 2;

  typedef logic [N_PAIRS-1:0] mask_t;

  // buffers of a chunk, as a log: one for halving-doubling or a copy, two for
  // recursive doubling, four for a trailing chunk whose buffers are twice the unit
  function automatic logic [LOG_W-1:0] need_of(logic hd, logic one_buffer, logic wide);
    if (hd || one_buffer) begin
      return 2'd0;
    end
    return wide ? 2'd2 : 2'd1;
  endfunction

  ctx_cfg_t                  cfg_q          [N_CTX];
  chunk_t                    next_chunk_q   [N_CTX];
  logic     [     N_CTX-1:0] all_started_q;
  count_t                    next_buf_q     [N_CTX];
  mask_t                     buf_busy_q     [N_CTX];
  mask_t                     slot_busy_q    [N_CTX];
  logic     [INFLIGHT_W-1:0] inflight_q     [N_CTX];
  logic     [ PENDING_W-1:0] pending_q      [N_CTX];
  logic     [  ISSUED_W-1:0] issued_q       [N_CTX];

  // registered start check
  logic     [     N_CTX-1:0] want_q;
  logic     [     N_CTX-1:0] recent_q;
  buf_t                      unit_base_q    [N_CTX];
  logic     [     N_CTX-1:0] unit_hd_q;
  logic     [     N_CTX-1:0] start_req;
  logic                      start_any;
  logic                      grant;
  logic                      start_held_q;
  ctx_id_t                   grant_ctx;
  // the arbiter's index output is used, not its one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [     N_CTX-1:0] start_gnt;
  /* verilator lint_on UNUSEDSIGNAL */

  ctx_cfg_t                  admit_cfg;

  // run of buffers each context would take, and the one granted
  mask_t                     unit_buf_mask  [N_CTX];
  chunk_t                    grant_chunk;
  // the granted run is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  mask_t                     grant_buf_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Settings at admission
  // ---------------------------------------------------------------------------

  always_comb begin
    admit_cfg = '0;
    admit_cfg.copy = admit_copy;
    admit_cfg.fold_odd = admit_fold_odd;
    admit_cfg.fold_even = admit_fold_even;
    admit_cfg.barrier = admit_barrier;
    admit_cfg.halving = admit_halving;
    admit_cfg.tail = admit_tail;
    admit_cfg.tail_wide = admit_tail_wide;
    admit_cfg.one_buffer = admit_copy;
    admit_cfg.early_sends = admit_early_sends;
    admit_cfg.steps = admit_steps;
    admit_cfg.block_log = admit_block_log;
    admit_cfg.buffers = admit_buffers;
    admit_cfg.hd_window = admit_hd_window;
    admit_cfg.last_chunk = admit_last_chunk;
    admit_cfg.survivor = admit_survivor;
  end

  // ---------------------------------------------------------------------------
  // Start arbitration
  // ---------------------------------------------------------------------------

  // An abort in the grant cycle may still start one unit, which the scheduler
  // then ignores.
  assign start_req = want_q;

  erm_rr_arb #(
      .N(N_CTX)
  ) u_start_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (start_req),
      .gnt_accept(grant),
      .gnt       (start_gnt),
      .gnt_idx   (grant_ctx),
      .gnt_valid (start_any)
  );

  // The granted unit waits in a register for the scheduler, which keeps the
  // arbiter off the slot read path.
  // A waiting start of a context that aborts is dropped, so it can never reach
  // the next collective in that context.
  assign start_valid = start_held_q && !ctx_abort[start_ctx];
  assign grant = start_any && load_room && (!start_valid || start_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_held_q <= 1'b0;
    end else begin
      if (grant) begin
        start_held_q <= 1'b1;
      end else if (start_take || !start_valid) begin
        start_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      start_ctx   <= grant_ctx;
      start_chunk <= grant_chunk;
      start_base  <= unit_base_q[grant_ctx];
      start_hd    <= unit_hd_q[grant_ctx];
    end
  end

  // ---------------------------------------------------------------------------
  // Per-context state
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    logic                   admit_here;
    logic                   start_here;
    logic                   free_here;
    logic                   hd_next;
    count_t                 ring_end;
    logic   [    LOG_W-1:0] next_need_log;
    logic   [    COUNT_W:0] need_end;
    buf_t                   base_next;
    logic   [    LOG_W-1:0] need_log;
    mask_t                  buf_mask;
    mask_t                  slot_mask;
    logic                   fits;
    logic   [PENDING_W-1:0] pending_add;
    logic   [PENDING_W-1:0] pending_sub;
    logic                   load_issue_here;
    logic                   wb_issue_here;
    logic   [ ISSUED_W-1:0] issued_add;
    logic   [ ISSUED_W-1:0] issued_sub;

    assign admit_here = admit_valid && (admit_ctx == ctx_id_t'(c));
    assign start_here = grant && (grant_ctx == ctx_id_t'(c));
    assign free_here = free_valid && (free_ctx == ctx_id_t'(c));

    // Next chunk's kind and its buffer base. Both are registered and change
    // only with a start, so the context sits out two cycles after each start.
    // Only a trailing chunk shorter than C falls back to recursive doubling.
    assign hd_next = cfg_q[c].halving &&
        !(cfg_q[c].tail && (next_chunk_q[c] == cfg_q[c].last_chunk));
    assign next_need_log = need_of(hd_next, cfg_q[c].one_buffer, cfg_q[c].tail_wide);
    assign need_end = {1'b0, next_buf_q[c]} + {1'b0, count_t'(1) << next_need_log};
    // halving-doubling chunks keep to the first min(W, n_h) buffers of the ring
    assign ring_end = hd_next ? cfg_q[c].hd_window : cfg_q[c].buffers;
    assign base_next = (need_end > {1'b0, ring_end}) ? '0 : buf_t'(next_buf_q[c]);

    assign need_log = need_of(unit_hd_q[c], cfg_q[c].one_buffer, cfg_q[c].tail_wide);
    assign buf_mask = run_mask(need_log) << unit_base_q[c];
    assign unit_buf_mask[c] = buf_mask;
    assign slot_mask = mask_t'(1) << next_chunk_q[c][PAIR_W-1:0];
    assign fits = ((buf_busy_q[c] & buf_mask) == '0) && ((slot_busy_q[c] & slot_mask) == '0);

    assign pending_add = (add_valid && (add_ctx == ctx_id_t'(c))) ? PENDING_W'(add_amount) : '0;
    assign load_issue_here = load_issue_valid && (load_issue_ctx == ctx_id_t'(c));
    assign wb_issue_here = wb_issue_valid && (wb_issue_ctx == ctx_id_t'(c));
    assign pending_sub = PENDING_W'(load_issue_here) + PENDING_W'(wb_issue_here) +
        PENDING_W'(post_retire_valid && (post_retire_ctx == ctx_id_t'(c))) +
        PENDING_W'(early_retire_valid && (early_retire_ctx == ctx_id_t'(c))) +
        ((load_drop_valid && (load_drop_ctx == ctx_id_t'(c))) ? PENDING_W'(load_drop_count) : '0) +
        ((early_drop_valid && (early_drop_ctx == ctx_id_t'(c))) ? PENDING_W'(early_drop_count) : '0) +
        ((wb_drop_valid && (wb_drop_ctx == ctx_id_t'(c))) ? PENDING_W'(wb_drop_count) : '0);

    // Work handed to the DMA engine counts until its done event, which never
    // comes once the context aborts, so an aborting context ignores this count.
    assign issued_add = ISSUED_W'(load_issue_here) + ISSUED_W'(wb_issue_here);
    assign issued_sub = ISSUED_W'(done_valid && (done_ctx == ctx_id_t'(c)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_q[c]         <= '0;
        next_chunk_q[c]  <= '0;
        all_started_q[c] <= 1'b1;
        next_buf_q[c]    <= '0;
        buf_busy_q[c]    <= '0;
        slot_busy_q[c]   <= '0;
        inflight_q[c]    <= '0;
        pending_q[c]     <= '0;
        issued_q[c]      <= '0;
        want_q[c]        <= 1'b0;
        recent_q[c]      <= 1'b0;
        unit_base_q[c]   <= '0;
        unit_hd_q[c]     <= 1'b0;
      end else if (admit_here) begin
        cfg_q[c]         <= admit_cfg;
        next_chunk_q[c]  <= '0;
        all_started_q[c] <= 1'b0;
        next_buf_q[c]    <= '0;
        buf_busy_q[c]    <= '0;
        slot_busy_q[c]   <= '0;
        inflight_q[c]    <= '0;
        pending_q[c]     <= '0;
        issued_q[c]      <= '0;
        want_q[c]        <= 1'b0;
      end else begin
        want_q[c] <= ctx_run[c] && !ctx_abort[c] && !all_started_q[c] && fits && !start_here &&
            !recent_q[c];
        recent_q[c] <= start_here;
        unit_base_q[c] <= base_next;
        unit_hd_q[c] <= hd_next;

        if (start_here) begin
          next_chunk_q[c] <= next_chunk_q[c] + 1'b1;
          all_started_q[c] <= (next_chunk_q[c] == cfg_q[c].last_chunk);
          next_buf_q[c] <= count_t'(unit_base_q[c]) + (count_t'(1) << need_log);
        end

        buf_busy_q[c] <= (buf_busy_q[c] & ~(free_here ? free_buf_mask : '0)) |
            (start_here ? buf_mask : '0);
        slot_busy_q[c] <= (slot_busy_q[c] & ~(free_here ? (mask_t'(1) << free_slot) : '0)) |
            (start_here ? slot_mask : '0);

        if (start_here != free_here) begin
          inflight_q[c] <= start_here ? inflight_q[c] + 1'b1 : inflight_q[c] - 1'b1;
        end
        pending_q[c] <= pending_q[c] + pending_add - pending_sub;
        issued_q[c]  <= issued_q[c] + issued_add - issued_sub;
      end
    end

    assign ctx_done[c] = all_started_q[c] && (inflight_q[c] == '0) && (pending_q[c] == '0) &&
        (issued_q[c] == '0);
    assign ctx_quiet[c] = (pending_q[c] == '0);
  end

  assign ctx_cfg = cfg_q;
  assign grant_chunk = next_chunk_q[grant_ctx];
  assign grant_buf_mask = unit_buf_mask[grant_ctx];

endmodule
