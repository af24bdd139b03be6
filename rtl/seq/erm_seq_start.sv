// Unit starts of the pair scheduler: per-context settings, buffer ring and open work
//
// A context runs its chunks as units: one chunk, or a whole halving-doubling
// segment. A unit takes a contiguous run of buffers from the context's ring
// and one chunk slot per chunk, and it may start only when all of them are
// free, so slots never alias and a late unit never overwrites live data. The
// start check is registered and one context is granted per cycle. Open work
// is counted per context in two parts: items in the sequencer's own queues,
// and loads and write-backs handed to the DMA engine.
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
    input logic          admit_segmented,
    input logic    [3:0] admit_steps,
    input count_t        admit_buffers,
    input chunk_t        admit_last_chunk,
    input rank_t         admit_survivor,
    input logic          admit_early_sends,

    // context control
    input  logic     [N_CTX-1:0] ctx_run,
    input  logic     [N_CTX-1:0] ctx_abort,
    output logic     [N_CTX-1:0] ctx_done,
    output logic     [N_CTX-1:0] ctx_quiet,
    output ctx_cfg_t             ctx_cfg     [N_CTX],
    output logic     [N_CTX-1:0] tail_started,

    // start grant
    input  logic    load_room,
    output logic    start_valid,
    input  logic    start_take,
    output ctx_id_t start_ctx,
    output chunk_t  start_chunk,
    output buf_t    start_base,
    output logic    start_seg,

    // end of a unit
    input logic                  free_valid,
    input ctx_id_t               free_ctx,
    input logic    [N_PAIRS-1:0] free_buf_mask,
    input logic    [N_PAIRS-1:0] free_slot_mask,

    // open work
    input logic               add_valid,
    input ctx_id_t            add_ctx,
    input logic    [     6:0] add_amount,
    input logic               done_valid,
    input ctx_id_t            done_ctx,
    input logic               post_retire_valid,
    input ctx_id_t            post_retire_ctx,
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
  localparam int unsigned LOG_W = 3;

  typedef logic [N_PAIRS-1:0] mask_t;

  // buffers of a unit: a segment takes p' or p'/2, a chunk one or two
  function automatic logic [2:0] need_of(logic fold_even, logic [3:0] steps, logic one_buffer,
                                         logic seg);
    if (seg) begin
      return fold_even ? 3'(steps) : 3'(steps - 4'd1);
    end
    return one_buffer ? 3'd0 : 3'd1;
  endfunction

  ctx_cfg_t                  cfg_q          [N_CTX];
  chunk_t                    next_chunk_q   [N_CTX];
  logic     [     N_CTX-1:0] all_started_q;
  count_t                    next_buf_q     [N_CTX];
  mask_t                     buf_busy_q     [N_CTX];
  mask_t                     slot_busy_q    [N_CTX];
  logic     [     N_CTX-1:0] tail_started_q;
  logic     [INFLIGHT_W-1:0] inflight_q     [N_CTX];
  logic     [ PENDING_W-1:0] pending_q      [N_CTX];
  logic     [  ISSUED_W-1:0] issued_q       [N_CTX];

  // registered start check
  logic     [     N_CTX-1:0] want_q;
  logic     [     N_CTX-1:0] recent_q;
  buf_t                      unit_base_q    [N_CTX];
  logic     [     N_CTX-1:0] unit_seg_q;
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
  block_t                    admit_seg_mask;

  // ---------------------------------------------------------------------------
  // Settings at admission
  // ---------------------------------------------------------------------------

  assign admit_seg_mask = admit_segmented ? (block_t'(1) << admit_steps) - 1'b1 : '0;

  always_comb begin
    admit_cfg = '0;
    admit_cfg.copy = admit_copy;
    admit_cfg.fold_odd = admit_fold_odd;
    admit_cfg.fold_even = admit_fold_even;
    admit_cfg.barrier = admit_barrier;
    admit_cfg.segmented = admit_segmented && !admit_fold_odd;
    admit_cfg.one_buffer = admit_copy || (admit_segmented && admit_fold_odd);
    admit_cfg.early_sends = admit_early_sends;
    admit_cfg.steps = admit_steps;
    admit_cfg.buffers = admit_buffers;
    admit_cfg.last_chunk = admit_last_chunk;
    admit_cfg.survivor = admit_survivor;
    admit_cfg.seg_mask = admit_fold_odd ? '0 : admit_seg_mask;
    admit_cfg.tail_block = (block_t'(admit_last_chunk) + 1'b1) & ~admit_seg_mask;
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
      start_chunk <= next_chunk_q[grant_ctx];
      start_base  <= unit_base_q[grant_ctx];
      start_seg   <= unit_seg_q[grant_ctx];
    end
  end

  // ---------------------------------------------------------------------------
  // Per-context state
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    logic                  admit_here;
    logic                  start_here;
    logic                  free_here;
    logic                  seg_next;
    logic  [    LOG_W-1:0] next_need_log;
    logic  [    COUNT_W:0] need_end;
    buf_t                  base_next;
    logic  [    LOG_W-1:0] need_log;
    logic  [    LOG_W-1:0] len_log;
    mask_t                 buf_mask;
    mask_t                 slot_mask;
    logic                  fits;
    logic  [PENDING_W-1:0] pending_add;
    logic  [PENDING_W-1:0] pending_sub;
    logic                  load_issue_here;
    logic                  wb_issue_here;
    logic  [ ISSUED_W-1:0] issued_add;
    logic  [ ISSUED_W-1:0] issued_sub;

    assign admit_here = admit_valid && (admit_ctx == ctx_id_t'(c));
    assign start_here = grant && (grant_ctx == ctx_id_t'(c));
    assign free_here = free_valid && (free_ctx == ctx_id_t'(c));

    // Next unit, a full segment or a single chunk, and its buffer base. Both
    // are registered and change only with a start, so the context sits out two
    // cycles after each start.
    assign seg_next = cfg_q[c].segmented &&
        ((next_chunk_q[c] | chunk_t'(cfg_q[c].seg_mask)) <= cfg_q[c].last_chunk);
    assign next_need_log = need_of(
        cfg_q[c].fold_even, cfg_q[c].steps, cfg_q[c].one_buffer, seg_next
    );
    assign need_end = {1'b0, next_buf_q[c]} + {1'b0, count_t'(1) << next_need_log};
    assign base_next = (need_end > {1'b0, cfg_q[c].buffers}) ? '0 : buf_t'(next_buf_q[c]);

    assign need_log = need_of(
        cfg_q[c].fold_even, cfg_q[c].steps, cfg_q[c].one_buffer, unit_seg_q[c]
    );
    assign len_log = unit_seg_q[c] ? LOG_W'(cfg_q[c].steps) : '0;
    assign buf_mask = run_mask(need_log) << unit_base_q[c];
    assign slot_mask = run_mask(len_log) << next_chunk_q[c][PAIR_W-1:0];
    assign fits = ((buf_busy_q[c] & buf_mask) == '0) && ((slot_busy_q[c] & slot_mask) == '0);

    assign pending_add = (add_valid && (add_ctx == ctx_id_t'(c))) ? PENDING_W'(add_amount) : '0;
    assign load_issue_here = load_issue_valid && (load_issue_ctx == ctx_id_t'(c));
    assign wb_issue_here = wb_issue_valid && (wb_issue_ctx == ctx_id_t'(c));
    assign pending_sub = PENDING_W'(load_issue_here) + PENDING_W'(wb_issue_here) +
        PENDING_W'(post_retire_valid && (post_retire_ctx == ctx_id_t'(c))) +
        ((load_drop_valid && (load_drop_ctx == ctx_id_t'(c))) ? PENDING_W'(load_drop_count) : '0) +
        ((wb_drop_valid && (wb_drop_ctx == ctx_id_t'(c))) ? PENDING_W'(wb_drop_count) : '0);

    // Work handed to the DMA engine counts until its done event, which never
    // comes once the context aborts, so an aborting context ignores this count.
    assign issued_add = ISSUED_W'(load_issue_here) + ISSUED_W'(wb_issue_here);
    assign issued_sub = ISSUED_W'(done_valid && (done_ctx == ctx_id_t'(c)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_q[c]          <= '0;
        next_chunk_q[c]   <= '0;
        all_started_q[c]  <= 1'b1;
        next_buf_q[c]     <= '0;
        buf_busy_q[c]     <= '0;
        slot_busy_q[c]    <= '0;
        tail_started_q[c] <= 1'b0;
        inflight_q[c]     <= '0;
        pending_q[c]      <= '0;
        issued_q[c]       <= '0;
        want_q[c]         <= 1'b0;
        recent_q[c]       <= 1'b0;
        unit_base_q[c]    <= '0;
        unit_seg_q[c]     <= 1'b0;
      end else if (admit_here) begin
        cfg_q[c]          <= admit_cfg;
        next_chunk_q[c]   <= '0;
        all_started_q[c]  <= 1'b0;
        next_buf_q[c]     <= '0;
        buf_busy_q[c]     <= '0;
        slot_busy_q[c]    <= '0;
        tail_started_q[c] <= 1'b0;
        inflight_q[c]     <= '0;
        pending_q[c]      <= '0;
        issued_q[c]       <= '0;
        want_q[c]         <= 1'b0;
      end else begin
        want_q[c] <= ctx_run[c] && !ctx_abort[c] && !all_started_q[c] && fits && !start_here &&
            !recent_q[c];
        recent_q[c] <= start_here;
        unit_base_q[c] <= base_next;
        unit_seg_q[c] <= seg_next;

        if (start_here) begin
          next_chunk_q[c] <= next_chunk_q[c] + (chunk_t'(1) << len_log);
          all_started_q[c] <= ((next_chunk_q[c] | ((chunk_t'(1) << len_log) - 1'b1)) ==
                               cfg_q[c].last_chunk);
          next_buf_q[c] <= count_t'(unit_base_q[c]) + (count_t'(1) << need_log);
          if (!unit_seg_q[c]) begin
            tail_started_q[c] <= 1'b1;
          end
        end

        buf_busy_q[c] <= (buf_busy_q[c] & ~(free_here ? free_buf_mask : '0)) |
            (start_here ? buf_mask : '0);
        slot_busy_q[c] <= (slot_busy_q[c] & ~(free_here ? free_slot_mask : '0)) |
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
  assign tail_started = tail_started_q;

endmodule
