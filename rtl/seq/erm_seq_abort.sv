// Abort triggers, kills and abort packets of the sequencer
//
// Destroys, watchdog expiries, peer abort packets, mismatches and host memory errors are
// registered and turned into one abort request per context. Kills go to the
// match pipeline one per cycle. From its kill on, an aborting context hands
// one abort packet per schedule partner to the issue pipeline, the fold
// partner first and then one per step distance. The next context follows in
// the cycle of the last packet. The packets do not hold up the context's
// completion, so they are offered at most every second cycle and the issue
// pipeline keeps the cycles between for the drops and completions of aborted
// contexts. A peer abort whose context has posted its completion since the
// receive parser saw it live leaves as a counter event instead.
module erm_seq_abort
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // context view
    input erm_ctx_key_t [N_CTX-1:0] ctx_keys,
    input logic         [N_CTX-1:0] ctx_abortable,
    input logic         [N_CTX-1:0] ctx_fold,
    input logic         [N_CTX-1:0] ctx_doubling,
    input logic         [      3:0] ctx_steps    [N_CTX],
    input status_e                  ctx_reason   [N_CTX],

    // triggers
    input  logic            comm_all_destroy_valid,
    input  comm_id_t        comm_all_destroy_comm,
    input  logic            wd_seq_expire_valid,
    input  ctx_id_t         wd_seq_expire_ctx,
    output logic            seq_wd_expire_ready,
    input  erm_peer_abort_t rx_seq_abort,
    input  erm_abort_t      uxp_seq_abort,
    input  erm_abort_t      dma_seq_abort,

    output logic    [N_CTX-1:0] abort_req,
    output status_e             abort_reason[N_CTX],

    // peer aborts that found their context gone
    output erm_cnt_evt_t late_abort,

    // kills
    input  logic    [N_CTX-1:0] kill_want,
    output logic                seq_uxp_kill_valid,
    output ctx_id_t             seq_uxp_kill_ctx,

    // abort packets
    input  logic    [N_CTX-1:0] notify_want,
    output logic                notify_done_valid,
    output ctx_id_t             notify_done_ctx,
    output logic                ctl_valid,
    input  logic                ctl_ready,
    output ctx_id_t             ctl_ctx,
    output logic    [      3:0] ctl_slot,
    output status_e             ctl_reason
);

  logic                        destroy_q;
  comm_id_t                    destroy_comm_q;
  logic                        expire_q;
  ctx_id_t                     expire_ctx_q;
  erm_peer_abort_t             peer_q;
  erm_abort_t                  mismatch_q;
  erm_abort_t                  host_err_q;
  logic            [N_CTX-1:0] peer_hit;
  logic                        late_next;
  logic                        late_valid_q;
  comm_id_t                    late_comm_q;
  cnt_idx_e                    late_idx_q;
  // the arbiters' index outputs are used, not their one-hot grants
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [N_CTX-1:0] kill_gnt;
  logic            [N_CTX-1:0] notify_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_id_t                     kill_idx;
  logic                        kill_any;
  logic            [N_CTX-1:0] kill_mask;
  logic                        kill_out_q;
  ctx_id_t                     kill_ctx_q;
  ctx_id_t                     notify_idx;
  logic                        notify_any;
  logic                        notify_busy_q;
  logic                        notify_take;
  logic                        notify_last;
  logic            [N_CTX-1:0] notify_mask;
  ctx_id_t                     notify_ctx_q;
  logic            [      3:0] notify_sent_q;
  logic            [      3:0] notify_slot;
  logic            [      3:0] first_slot;
  logic            [      3:0] last_slot;
  logic                        ctl_gap_q;

  // ---------------------------------------------------------------------------
  // Triggers
  // ---------------------------------------------------------------------------

  assign seq_wd_expire_ready = 1'b1;

  // A destroy is compared one cycle later, against the keys that include a
  // context admitted in the destroy cycle itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      destroy_q      <= 1'b0;
      destroy_comm_q <= '0;
      expire_q       <= 1'b0;
      expire_ctx_q   <= '0;
      peer_q         <= '0;
      mismatch_q     <= '0;
      host_err_q     <= '0;
    end else begin
      destroy_q      <= comm_all_destroy_valid;
      destroy_comm_q <= comm_all_destroy_comm;
      expire_q       <= wd_seq_expire_valid;
      expire_ctx_q   <= wd_seq_expire_ctx;
      peer_q         <= rx_seq_abort;
      mismatch_q     <= uxp_seq_abort;
      host_err_q     <= dma_seq_abort;
    end
  end

  for (genvar c = 0; c < N_CTX; c++) begin : g_trigger
    logic destroy_hit;
    logic expire_hit;
    logic mismatch_hit;
    logic host_err_hit;

    assign destroy_hit = destroy_q && (ctx_keys[c].comm == destroy_comm_q);
    assign expire_hit = expire_q && (expire_ctx_q == ctx_id_t'(c));
    assign peer_hit[c] = peer_q.valid && peer_q.ctx_hit && (peer_q.ctx == ctx_id_t'(c)) &&
        ctx_keys[c].valid && (ctx_keys[c].comm == peer_q.comm) &&
        (ctx_keys[c].gen == peer_q.gen) && (ctx_keys[c].seq == peer_q.seq);
    assign mismatch_hit = mismatch_q.valid && (mismatch_q.ctx == ctx_id_t'(c));
    assign host_err_hit = host_err_q.valid && (host_err_q.ctx == ctx_id_t'(c));

    assign abort_req[c] = ctx_abortable[c] && (destroy_hit || expire_hit || peer_hit[c] ||
                                               mismatch_hit || host_err_hit);

    always_comb begin
      if (destroy_hit) begin
        abort_reason[c] = ST_ABORT_DESTROY;
      end else if (mismatch_hit) begin
        abort_reason[c] = mismatch_q.reason;
      end else if (host_err_hit) begin
        abort_reason[c] = host_err_q.reason;
      end else if (peer_hit[c]) begin
        abort_reason[c] = ST_PEER_ABORT;
      end else begin
        abort_reason[c] = ST_ABORT_WATCHDOG;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Late peer aborts
  // ---------------------------------------------------------------------------

  // The parser found the context live, but its key has been cleared or taken by
  // another collective since. The packet then counts as one without a live
  // context, with the parser's view of the communicator. The early-abort table
  // does not apply, because its seq has been admitted.
  assign late_next  = peer_q.valid && peer_q.ctx_hit && (peer_hit == '0);
  assign late_abort = '{valid: late_valid_q, comm: late_comm_q, idx: late_idx_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
    end else begin
      late_valid_q <= late_next;
    end
  end

  always_ff @(posedge clk) begin
    if (late_next) begin
      late_comm_q <= peer_q.comm_valid ? peer_q.comm : '0;
      late_idx_q  <= peer_q.comm_valid ? CNT_STALE_DROP : CNT_INVALID_COMM;
    end
  end

  // ---------------------------------------------------------------------------
  // Kills
  // ---------------------------------------------------------------------------

  // The kill leaves from a flop, because the match pipeline's paths from it to the pair
  // reports are long. The context in that flop stays masked until its kill is marked sent.
  assign kill_mask = kill_out_q ? (N_CTX'(1) << kill_ctx_q) : '0;

  erm_rr_arb #(
      .N(N_CTX)
  ) u_kill_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (kill_want & ~kill_mask),
      .gnt_accept(1'b1),
      .gnt       (kill_gnt),
      .gnt_idx   (kill_idx),
      .gnt_valid (kill_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_out_q <= 1'b0;
      kill_ctx_q <= '0;
    end else begin
      kill_out_q <= kill_any;
      if (kill_any) begin
        kill_ctx_q <= kill_idx;
      end
    end
  end

  assign seq_uxp_kill_valid = kill_out_q;
  assign seq_uxp_kill_ctx = kill_ctx_q;

  // ---------------------------------------------------------------------------
  // Abort packets
  // ---------------------------------------------------------------------------

  // The context in flight and the one just done are still wanted for a cycle.
  assign notify_mask = (notify_busy_q ? (N_CTX'(1) << notify_ctx_q) : '0) |
      (notify_done_valid ? (N_CTX'(1) << notify_done_ctx) : '0);

  erm_rr_arb #(
      .N(N_CTX)
  ) u_notify_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (notify_want & ~notify_mask),
      .gnt_accept(notify_take),
      .gnt       (notify_gnt),
      .gnt_idx   (notify_idx),
      .gnt_valid (notify_any)
  );

  // the partner slots come from the registered context, off the arbiter's path
  assign first_slot  = ctx_fold[notify_ctx_q] ? 4'(HANDLE_FOLD) : 4'(HANDLE_DOUBLING_BASE);
  assign last_slot   = ctx_doubling[notify_ctx_q] ? ctx_steps[notify_ctx_q] : 4'(HANDLE_FOLD);
  assign notify_slot = first_slot + notify_sent_q;
  assign notify_last = ctl_valid && ctl_ready && (notify_slot == last_slot);
  assign notify_take = notify_any && (!notify_busy_q || notify_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notify_busy_q     <= 1'b0;
      notify_ctx_q      <= '0;
      notify_sent_q     <= '0;
      notify_done_valid <= 1'b0;
      notify_done_ctx   <= '0;
      ctl_gap_q         <= 1'b0;
    end else begin
      ctl_gap_q         <= ctl_valid && ctl_ready;
      notify_done_valid <= notify_last;
      notify_done_ctx   <= notify_ctx_q;
      if (notify_take) begin
        notify_busy_q <= 1'b1;
        notify_ctx_q  <= notify_idx;
        notify_sent_q <= '0;
      end else if (notify_last) begin
        notify_busy_q <= 1'b0;
      end else if (ctl_valid && ctl_ready) begin
        notify_sent_q <= notify_sent_q + 1'b1;
      end
    end
  end

  assign ctl_valid  = notify_busy_q && !ctl_gap_q;
  assign ctl_ctx    = notify_ctx_q;
  assign ctl_slot   = notify_slot;
  assign ctl_reason = ctx_reason[notify_ctx_q];

endmodule
