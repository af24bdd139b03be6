// Per-context watchdog.
//
// A scan pointer visits one context per cycle, so every context is visited
// once every 64 cycles, and each visit adds one to that context's count of
// visits since its last start or progress event. A context expires at the
// visit where the count reaches WATCHDOG_LIMIT / 64 + 2, which lands between
// LIMIT and LIMIT + 130 cycles after the last progress. An expiry that finds
// the output busy is found again at the next visit, so none is lost.
module erm_watchdog
  import erm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input erm_ctl_t regs_all_ctl,

    input logic    seq_wd_start_valid,
    input ctx_id_t seq_wd_start_ctx,
    input logic    seq_wd_stop_valid,
    input ctx_id_t seq_wd_stop_ctx,
    input logic    seq_wd_progress_valid,
    input ctx_id_t seq_wd_progress_ctx,

    output logic    wd_seq_expire_valid,
    output ctx_id_t wd_seq_expire_ctx,
    input  logic    seq_wd_expire_ready
);

  localparam int unsigned LIMIT_W = $bits(regs_all_ctl.watchdog_limit);
  localparam int unsigned VISITS_W = LIMIT_W - CTX_W + 1;

  typedef logic [VISITS_W-1:0] visits_t;

  logic [N_CTX-1:0] active_q;
  logic [N_CTX-1:0] fired_q;
  visits_t [N_CTX-1:0] visits_q;

  logic limit_on_q;
  visits_t threshold_q;
  ctx_id_t scan_ctx_q;

  // visit pipeline
  logic visit_valid_q1;
  ctx_id_t visit_ctx_q1;
  logic visit_active_q1;
  logic visit_fired_q1;
  visits_t visit_count_q1;
  logic visit_kill_q1;
  logic visit_write;
  visits_t visit_next;
  logic visit_expire;

  logic out_valid_q;
  ctx_id_t out_ctx_q;
  logic out_free;

  function automatic logic touches(ctx_id_t ctx, logic start_valid, ctx_id_t start_ctx,
                                   logic stop_valid, ctx_id_t stop_ctx, logic progress_valid,
                                   ctx_id_t progress_ctx);
    return (start_valid && (start_ctx == ctx)) || (stop_valid && (stop_ctx == ctx)) ||
        (progress_valid && (progress_ctx == ctx));
  endfunction

  // only the limit is used here
  erm_ctl_t unused_ctl;
  assign unused_ctl = regs_all_ctl;

  // limit in visits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_on_q  <= 1'b0;
      threshold_q <= '0;
    end else begin
      limit_on_q  <= (regs_all_ctl.watchdog_limit != '0);
      threshold_q <= visits_t'(regs_all_ctl.watchdog_limit[LIMIT_W-1:CTX_W]) + visits_t'(2);
    end
  end

  // read one context per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_ctx_q     <= '0;
      visit_valid_q1 <= 1'b0;
      visit_kill_q1  <= 1'b0;
    end else begin
      scan_ctx_q <= scan_ctx_q + 1'b1;
      visit_valid_q1 <= 1'b1;
      visit_kill_q1 <= touches(
          scan_ctx_q,
          seq_wd_start_valid,
          seq_wd_start_ctx,
          seq_wd_stop_valid,
          seq_wd_stop_ctx,
          seq_wd_progress_valid,
          seq_wd_progress_ctx
      );
    end
  end

  always_ff @(posedge clk) begin
    visit_ctx_q1    <= scan_ctx_q;
    visit_active_q1 <= active_q[scan_ctx_q];
    visit_fired_q1  <= fired_q[scan_ctx_q];
    visit_count_q1  <= visits_q[scan_ctx_q];
  end

  // An event on the visited context in either cycle of the visit wins, because
  // the count read in the first cycle is stale by then.
  assign visit_write = visit_valid_q1 && !visit_kill_q1 && !touches(
      visit_ctx_q1,
      seq_wd_start_valid,
      seq_wd_start_ctx,
      seq_wd_stop_valid,
      seq_wd_stop_ctx,
      seq_wd_progress_valid,
      seq_wd_progress_ctx
  );
  assign visit_next = (visit_count_q1 == '1) ? visit_count_q1 : visit_count_q1 + 1'b1;
  assign out_free = !out_valid_q || seq_wd_expire_ready;
  assign visit_expire = visit_write && visit_active_q1 && !visit_fired_q1 && limit_on_q &&
      (visit_next >= threshold_q) && out_free;

  // context state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      fired_q  <= '0;
      visits_q <= '0;
    end else begin
      for (int unsigned c = 0; c < N_CTX; c++) begin
        if ((seq_wd_start_valid && (seq_wd_start_ctx == ctx_id_t'(c))) ||
            (seq_wd_progress_valid && (seq_wd_progress_ctx == ctx_id_t'(c)))) begin
          visits_q[c] <= '0;
          fired_q[c]  <= 1'b0;
        end else if (visit_write && (visit_ctx_q1 == ctx_id_t'(c))) begin
          visits_q[c] <= visit_next;
          if (visit_expire) begin
            fired_q[c] <= 1'b1;
          end
        end
        if (seq_wd_start_valid && (seq_wd_start_ctx == ctx_id_t'(c))) begin
          active_q[c] <= 1'b1;
        end else if (seq_wd_stop_valid && (seq_wd_stop_ctx == ctx_id_t'(c))) begin
          active_q[c] <= 1'b0;
        end
      end
    end
  end

  // expiry output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_ctx_q   <= '0;
    end else begin
      if (visit_expire) begin
        out_valid_q <= 1'b1;
        out_ctx_q   <= visit_ctx_q1;
      end else if (seq_wd_expire_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign wd_seq_expire_valid = out_valid_q;
  assign wd_seq_expire_ctx   = out_ctx_q;

endmodule
