// Context table of the sequencer: life of each of the 64 contexts
//
// A context is taken at admission, runs once its pages are mapped, and ends in
// a fixed order: an abort first kills the context in the match pipeline and
// waits until the sequencer's queues hold none of its work and the DMA engine
// shows none started, then the pages go back and the completion is posted. An aborted context hands over its abort packets from
// the kill on, and its completion does not wait for them. The context is freed
// and its generation user released once the completion has left and every
// abort packet has been handed over, so the slot keeps what the packets need.
module erm_seq_ctx
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // admission
    input  logic           admit_valid,
    input  ctx_id_t        admit_ctx,
    input  comm_id_t       admit_comm,
    input  gen_t           admit_gen,
    input  seq_t           admit_seq,
    input  cq_id_t         admit_cq,
    input  npages_t        admit_pages,
    input  logic           admit_fold,
    input  logic           admit_doubling,
    input  logic     [3:0] admit_steps,
    input  logic           admit_early_abort,
    input  logic           alloc_accept_valid,
    input  ctx_id_t        alloc_accept_ctx,
    input  logic           alloc_skip_valid,
    input  logic           scr_seq_alloc_done,
    input  npages_t        scr_seq_alloc_pages,
    output logic           free_ctx_valid,
    output ctx_id_t        free_ctx,

    // scheduler and issue
    output logic [N_CTX-1:0] ctx_run,
    output logic [N_CTX-1:0] ctx_abort,
    input  logic [N_CTX-1:0] ctx_done,
    input  logic [N_CTX-1:0] ctx_quiet,
    input  logic [N_CTX-1:0] post_hold,
    input  logic [N_CTX-1:0] dma_seq_ctx_busy,
    input  logic [N_CTX-1:0] ctx_dead,

    // aborts
    input  logic         [N_CTX-1:0] abort_req,
    input  status_e                  abort_reason        [N_CTX],
    output erm_ctx_key_t [N_CTX-1:0] ctx_keys,
    output logic         [N_CTX-1:0] ctx_abortable,
    output logic         [N_CTX-1:0] ctx_fold,
    output logic         [N_CTX-1:0] ctx_doubling,
    output logic         [      3:0] ctx_steps           [N_CTX],
    output status_e                  ctx_reason          [N_CTX],
    output logic         [N_CTX-1:0] kill_want,
    input  logic                     seq_uxp_kill_valid,
    input  ctx_id_t                  seq_uxp_kill_ctx,
    input  logic                     uxp_seq_killed_valid,
    input  ctx_id_t                  uxp_seq_killed_ctx,
    output logic         [N_CTX-1:0] notify_want,
    input  logic                     notify_done_valid,
    input  ctx_id_t                  notify_done_ctx,

    // page release
    output logic          seq_scr_free_valid,
    input  logic          scr_seq_free_ready,
    output erm_page_req_t seq_scr_free,
    input  logic          scr_seq_free_done,

    // completion
    input  logic    [N_CQ-1:0] cq_seq_ready,
    output logic               cpl_valid,
    input  logic               cpl_ready,
    output ctx_id_t            cpl_ctx,
    output status_e            cpl_status,
    input  logic               cpl_done_valid,
    input  logic               cpl_bounce_valid,
    input  ctx_id_t            cpl_done_ctx,

    // generation users, watchdog, status
    output logic               seq_comm_release_valid,
    output comm_id_t           seq_comm_release_comm,
    output gen_t               seq_comm_release_gen,
    output logic               seq_wd_stop_valid,
    output ctx_id_t            seq_wd_stop_ctx,
    output logic               seq_regs_idle,
    output logic     [CTX_W:0] seq_regs_live_count
);

  localparam int unsigned PEND_DEPTH = 4;

  // We look at a context's DMA busy bit only from the eighth cycle after its
  // abort. A load or write-back handed over just before the abort can still
  // start while the DMA engine learns of the abort through the keys, and its
  // busy bit then needs a cycle to rise and one more through our register.
  // Eight cycles leave room for two more register stages on either side.
  localparam int unsigned BUSY_MARGIN_W = 3;

  typedef enum logic [2:0] {
    CTX_FREE,
    CTX_ALLOC,
    CTX_RUN,
    CTX_KILL,
    CTX_PAGES,
    CTX_NOTIFY,
    CTX_CPL
  } ctx_state_e;

  ctx_state_e                              state_q          [N_CTX];
  logic         [               N_CTX-1:0] aborting_q;
  status_e                                 reason_q         [N_CTX];
  logic         [               N_CTX-1:0] kill_sent_q;
  logic         [               N_CTX-1:0] killed_q;
  logic         [               N_CTX-1:0] free_sent_q;
  logic         [               N_CTX-1:0] cpl_sent_q;
  logic         [               N_CTX-1:0] notified_q;
  cq_id_t                                  cq_q             [N_CTX];
  npages_t                                 pages_q          [N_CTX];
  logic         [               N_CTX-1:0] fold_q;
  logic         [               N_CTX-1:0] doubling_q;
  logic         [                     3:0] steps_q          [N_CTX];
  erm_ctx_key_t [               N_CTX-1:0] keys_q;
  logic         [       BUSY_MARGIN_W-1:0] abort_age_q      [N_CTX];
  logic         [               N_CTX-1:0] dma_busy_q;
  logic         [               N_CTX-1:0] dead_q;
  logic         [               N_CTX-1:0] admit_free;

  logic         [               N_CTX-1:0] is_free;
  logic         [               N_CTX-1:0] in_notice;
  logic         [               N_CTX-1:0] in_kill;
  logic         [               N_CTX-1:0] free_want;
  logic         [               N_CTX-1:0] cpl_want;

  // allocations and frees outstanding at the scratch manager, answered in order
  logic                                    alloc_done_valid;
  ctx_id_t                                 alloc_done_ctx;
  logic                                    free_done_valid;
  ctx_id_t                                 free_done_ctx;
  logic                                    free_pend_room;

  // request registers of the two valid/ready ports
  logic                                    free_req_q;
  ctx_id_t                                 free_req_ctx_q;
  npages_t                                 free_req_pages_q;
  // the arbiters' index outputs are used, not their one-hot grants
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [               N_CTX-1:0] free_gnt;
  logic         [               N_CTX-1:0] cpl_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_id_t                                 free_pick;
  logic                                    free_pick_valid;
  logic                                    free_take;
  logic                                    cpl_req_q;
  ctx_id_t                                 cpl_req_ctx_q;
  ctx_id_t                                 cpl_pick;
  logic                                    cpl_pick_valid;
  logic                                    cpl_take;

  // contexts whose completion has left and whose abort packets are all out
  logic         [               N_CTX-1:0] notice_done;
  ctx_id_t                                 notice_pick;
  logic                                    notice_any;
  logic                                    notice_free;
  logic                                    cpl_release;

  // Queue room and fill are watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    alloc_pend_room;
  logic         [$clog2(PEND_DEPTH+1)-1:0] alloc_pend_fill;
  logic         [$clog2(PEND_DEPTH+1)-1:0] free_pend_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  erm_fifo #(
      .data_t(ctx_id_t),
      .DEPTH (PEND_DEPTH)
  ) u_alloc_pend (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(alloc_accept_valid),
      .push_ready(alloc_pend_room),
      .push_data (alloc_accept_ctx),
      .pop_valid (alloc_done_valid),
      .pop_ready (scr_seq_alloc_done),
      .pop_data  (alloc_done_ctx),
      .fill_count(alloc_pend_fill)
  );

  erm_fifo #(
      .data_t(ctx_id_t),
      .DEPTH (PEND_DEPTH)
  ) u_free_pend (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(seq_scr_free_valid && scr_seq_free_ready),
      .push_ready(free_pend_room),
      .push_data (free_req_ctx_q),
      .pop_valid (free_done_valid),
      .pop_ready (scr_seq_free_done),
      .pop_data  (free_done_ctx),
      .fill_count(free_pend_fill)
  );

  // ---------------------------------------------------------------------------
  // Per-context state
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    logic admit_here;
    logic alloc_here;
    logic skip_here;
    logic kill_here;
    logic killed_here;
    logic free_here;
    logic free_back_here;
    logic notify_here;
    logic cpl_take_here;
    logic cpl_done_here;
    logic cpl_bounce_here;
    logic owes_here;
    logic notice_free_here;

    assign admit_here = admit_valid && (admit_ctx == ctx_id_t'(c));
    assign skip_here = alloc_skip_valid && (alloc_accept_ctx == ctx_id_t'(c));
    assign alloc_here = skip_here ||
        (alloc_done_valid && scr_seq_alloc_done && (alloc_done_ctx == ctx_id_t'(c)));
    assign kill_here = seq_uxp_kill_valid && (seq_uxp_kill_ctx == ctx_id_t'(c));
    assign killed_here = uxp_seq_killed_valid && (uxp_seq_killed_ctx == ctx_id_t'(c));
    assign free_here = free_take && (free_pick == ctx_id_t'(c));
    assign free_back_here = free_done_valid && scr_seq_free_done && (free_done_ctx == ctx_id_t'(c));
    assign notify_here = notify_done_valid && (notify_done_ctx == ctx_id_t'(c));
    assign cpl_take_here = cpl_take && (cpl_pick == ctx_id_t'(c));
    assign cpl_done_here = cpl_done_valid && (cpl_done_ctx == ctx_id_t'(c));
    assign cpl_bounce_here = cpl_bounce_valid && (cpl_done_ctx == ctx_id_t'(c));
    assign owes_here = aborting_q[c] && !notified_q[c] && !notify_here;
    assign notice_free_here = notice_free && (notice_pick == ctx_id_t'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[c]     <= CTX_FREE;
        aborting_q[c]  <= 1'b0;
        reason_q[c]    <= ST_OK;
        kill_sent_q[c] <= 1'b0;
        killed_q[c]    <= 1'b0;
        free_sent_q[c] <= 1'b0;
        cpl_sent_q[c]  <= 1'b0;
        notified_q[c]  <= 1'b0;
        keys_q[c]      <= '0;
        cq_q[c]        <= '0;
        pages_q[c]     <= '0;
        fold_q[c]      <= 1'b0;
        doubling_q[c]  <= 1'b0;
        steps_q[c]     <= '0;
        abort_age_q[c] <= '0;
      end else if (admit_here) begin
        state_q[c] <= CTX_ALLOC;
        aborting_q[c] <= admit_early_abort;
        reason_q[c] <= admit_early_abort ? ST_PEER_ABORT : ST_OK;
        kill_sent_q[c] <= 1'b0;
        killed_q[c] <= 1'b0;
        free_sent_q[c] <= 1'b0;
        cpl_sent_q[c] <= 1'b0;
        notified_q[c] <= !(admit_fold || admit_doubling);
        keys_q[c] <= '{
            valid: 1'b1,
            aborting: admit_early_abort,
            inc: keys_q[c].inc + 1'b1,
            comm: admit_comm,
            gen: admit_gen,
            seq: admit_seq
        };
        cq_q[c] <= admit_cq;
        pages_q[c] <= admit_pages;
        fold_q[c] <= admit_fold;
        doubling_q[c] <= admit_doubling;
        steps_q[c] <= admit_steps;
        abort_age_q[c] <= '0;
      end else begin
        // First abort request wins. The tag moves on, so work queued before
        // the abort stays dead after the completion clears the key.
        if (abort_req[c] && !aborting_q[c]) begin
          aborting_q[c] <= 1'b1;
          reason_q[c] <= abort_reason[c];
          keys_q[c].aborting <= 1'b1;
          keys_q[c].inc <= keys_q[c].inc + 1'b1;
        end
        if (aborting_q[c] && (abort_age_q[c] != '1)) begin
          abort_age_q[c] <= abort_age_q[c] + 1'b1;
        end
        if (kill_here) begin
          kill_sent_q[c] <= 1'b1;
        end
        if (killed_here) begin
          killed_q[c] <= 1'b1;
        end
        if (free_here) begin
          free_sent_q[c] <= 1'b1;
        end
        if (notify_here) begin
          notified_q[c] <= 1'b1;
        end
        if (cpl_take_here) begin
          cpl_sent_q[c] <= 1'b1;
        end else if (cpl_bounce_here) begin
          cpl_sent_q[c] <= 1'b0;
        end

        unique case (state_q[c])
          CTX_ALLOC: begin
            if (alloc_here) begin
              state_q[c] <= CTX_RUN;
              pages_q[c] <= skip_here ? '0 : scr_seq_alloc_pages;
            end
          end
          CTX_RUN: begin
            if (aborting_q[c]) begin
              state_q[c] <= CTX_KILL;
            end else if (ctx_done[c]) begin
              state_q[c] <= CTX_PAGES;
            end
          end
          CTX_KILL: begin
            if (kill_sent_q[c] && killed_q[c] && ctx_quiet[c] && (abort_age_q[c] == '1) &&
                !dma_busy_q[c]) begin
              state_q[c] <= CTX_PAGES;
            end
          end
          CTX_PAGES: begin
            if (free_back_here) begin
              state_q[c] <= CTX_CPL;
            end
          end
          CTX_CPL: begin
            if (cpl_done_here) begin
              state_q[c] <= owes_here ? CTX_NOTIFY : CTX_FREE;
              keys_q[c].valid <= 1'b0;
            end
          end
          CTX_NOTIFY: begin
            if (notice_free_here) begin
              state_q[c] <= CTX_FREE;
            end
          end
          default: begin
          end
        endcase
      end
    end

    assign is_free[c] = (state_q[c] == CTX_FREE);
    assign in_notice[c] = (state_q[c] == CTX_NOTIFY);
    assign in_kill[c] = (state_q[c] == CTX_KILL);
    assign ctx_run[c] = (state_q[c] == CTX_RUN) && !aborting_q[c];
    assign ctx_abort[c] = aborting_q[c];
    assign ctx_abortable[c] = ((state_q[c] == CTX_ALLOC) || (state_q[c] == CTX_RUN)) &&
        !aborting_q[c];
    assign kill_want[c] = in_kill[c] && !kill_sent_q[c];
    assign free_want[c] = (state_q[c] == CTX_PAGES) && !free_sent_q[c];
    // a context without partners starts out notified
    assign notify_want[c] = aborting_q[c] && !notified_q[c] &&
        ((state_q[c] == CTX_KILL) || (state_q[c] == CTX_PAGES) || (state_q[c] == CTX_CPL) ||
         (state_q[c] == CTX_NOTIFY));
    assign notice_done[c] = (state_q[c] == CTX_NOTIFY) && notified_q[c];
    assign cpl_want[c] = (state_q[c] == CTX_CPL) && !cpl_sent_q[c] && cq_seq_ready[cq_q[c]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_busy_q <= '0;
      dead_q     <= '0;
    end else begin
      dma_busy_q <= dma_seq_ctx_busy;
      dead_q     <= ctx_dead | post_hold;
    end
  end

  // A free slot with dead work left is kept from admission, so its tag cannot come round while
  // the work waits. Posts of its aborted life still on their way to the match pipeline count as
  // such work, since the kill does not wait for them. The slot still counts as free everywhere
  // else.
  assign admit_free = is_free & ~dead_q;

  assign ctx_keys = keys_q;
  assign ctx_fold = fold_q;
  assign ctx_doubling = doubling_q;
  assign ctx_steps = steps_q;
  assign ctx_reason = reason_q;

  // ---------------------------------------------------------------------------
  // Page release port
  // ---------------------------------------------------------------------------

  erm_rr_arb #(
      .N(N_CTX)
  ) u_free_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (free_want),
      .gnt_accept(free_take),
      .gnt       (free_gnt),
      .gnt_idx   (free_pick),
      .gnt_valid (free_pick_valid)
  );

  assign free_take = free_pick_valid && (!free_req_q || (seq_scr_free_valid && scr_seq_free_ready));

  // The page count is copied into the request register, so the port comes
  // straight from flops. It holds still while the context waits in CTX_PAGES.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_req_q       <= 1'b0;
      free_req_ctx_q   <= '0;
      free_req_pages_q <= '0;
    end else if (free_take) begin
      free_req_q       <= 1'b1;
      free_req_ctx_q   <= free_pick;
      free_req_pages_q <= pages_q[free_pick];
    end else if (seq_scr_free_valid && scr_seq_free_ready) begin
      free_req_q <= 1'b0;
    end
  end

  // at most PEND_DEPTH releases wait for their done pulse
  assign seq_scr_free_valid = free_req_q && free_pend_room;
  assign seq_scr_free = '{ctx: free_req_ctx_q, pages: free_req_pages_q};

  // ---------------------------------------------------------------------------
  // Completion requests, one at a time
  // ---------------------------------------------------------------------------

  erm_rr_arb #(
      .N(N_CTX)
  ) u_cpl_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (cpl_want),
      .gnt_accept(cpl_take),
      .gnt       (cpl_gnt),
      .gnt_idx   (cpl_pick),
      .gnt_valid (cpl_pick_valid)
  );

  assign cpl_take = cpl_pick_valid && (!cpl_req_q || (cpl_valid && cpl_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_req_q     <= 1'b0;
      cpl_req_ctx_q <= '0;
    end else if (cpl_take) begin
      cpl_req_q     <= 1'b1;
      cpl_req_ctx_q <= cpl_pick;
    end else if (cpl_valid && cpl_ready) begin
      cpl_req_q <= 1'b0;
    end
  end

  assign cpl_valid = cpl_req_q;
  assign cpl_ctx = cpl_req_ctx_q;
  assign cpl_status = aborting_q[cpl_req_ctx_q] ? reason_q[cpl_req_ctx_q] : ST_OK;

  // ---------------------------------------------------------------------------
  // Release, watchdog stop and status
  // ---------------------------------------------------------------------------

  // A context that owed abort packets at its completion is freed later, in a
  // cycle without a completion, because the release port takes one a cycle.
  assign cpl_release = cpl_done_valid && !(aborting_q[cpl_done_ctx] && !notified_q[cpl_done_ctx] &&
                                           !(notify_done_valid && (notify_done_ctx == cpl_done_ctx)));
  assign notice_any = (notice_done != '0);
  assign notice_free = notice_any && !cpl_release;

  always_comb begin
    notice_pick = '0;
    for (int c = N_CTX - 1; c >= 0; c--) begin
      if (notice_done[c]) begin
        notice_pick = ctx_id_t'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_comm_release_valid <= 1'b0;
      seq_comm_release_comm  <= '0;
      seq_comm_release_gen   <= '0;
      seq_wd_stop_valid      <= 1'b0;
      seq_wd_stop_ctx        <= '0;
    end else begin
      seq_comm_release_valid <= cpl_release || notice_free;
      if (cpl_release) begin
        seq_comm_release_comm <= keys_q[cpl_done_ctx].comm;
        seq_comm_release_gen  <= keys_q[cpl_done_ctx].gen;
      end else begin
        seq_comm_release_comm <= keys_q[notice_pick].comm;
        seq_comm_release_gen  <= keys_q[notice_pick].gen;
      end
      seq_wd_stop_valid <= cpl_done_valid;
      seq_wd_stop_ctx   <= cpl_done_ctx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_ctx_valid      <= 1'b0;
      free_ctx            <= '0;
      seq_regs_live_count <= '0;
      seq_regs_idle       <= 1'b1;
    end else begin
      free_ctx_valid <= |admit_free;
      for (int c = N_CTX - 1; c >= 0; c--) begin
        if (admit_free[c]) begin
          free_ctx <= ctx_id_t'(c);
        end
      end
      // a context that only owes abort packets is no longer live
      seq_regs_live_count <= (CTX_W + 1)'(N_CTX - $countones(is_free | in_notice));
      seq_regs_idle <= &is_free;
    end
  end

endmodule
