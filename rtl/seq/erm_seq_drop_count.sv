// Per-context count of queued work, split into live and dead
//
// Each context counts its queued work units live until it aborts. Then the
// lowest aborting context with live work is swept: its live count moves to
// the dead count in one cycle and is reported as dropped a cycle later. Dead
// units leave when the queue head skips them.
module erm_seq_drop_count
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [N_CTX-1:0] ctx_abort,

    input logic               push_valid,
    input ctx_id_t            push_ctx,
    input logic    [PAGE_W:0] push_amount,
    input logic               issue_valid,
    input ctx_id_t            issue_ctx,
    input logic               skip_valid,
    input ctx_id_t            skip_ctx,
    input logic    [PAGE_W:0] skip_amount,

    output logic    [N_CTX-1:0] dead_any,
    output logic                drop_valid,
    output ctx_id_t             drop_ctx,
    output logic    [ PAGE_W:0] drop_count
);

  typedef logic [PAGE_W:0] drop_t;

  drop_t               live_q     [N_CTX];
  drop_t               dead_q     [N_CTX];
  logic    [N_CTX-1:0] sweep_want;
  logic                sweep;
  ctx_id_t             sweep_ctx;

  always_comb begin
    sweep_ctx = '0;
    for (int c = N_CTX - 1; c >= 0; c--) begin
      if (sweep_want[c]) begin
        sweep_ctx = ctx_id_t'(c);
      end
    end
  end

  for (genvar c = 0; c < N_CTX; c++) begin : g_count
    logic  here_sweep;
    drop_t pushed;
    drop_t skipped;

    assign here_sweep = sweep && (sweep_ctx == ctx_id_t'(c));
    assign pushed = (push_valid && (push_ctx == ctx_id_t'(c))) ? push_amount : '0;
    assign skipped = (skip_valid && (skip_ctx == ctx_id_t'(c))) ? skip_amount : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q[c] <= '0;
        dead_q[c] <= '0;
      end else begin
        live_q[c] <= (here_sweep ? '0 :
            live_q[c] - drop_t'(issue_valid && (issue_ctx == ctx_id_t'(c)))) + pushed;
        dead_q[c] <= dead_q[c] + (here_sweep ? live_q[c] : '0) - skipped;
      end
    end

    assign dead_any[c]   = (dead_q[c] != '0);
    assign sweep_want[c] = ctx_abort[c] && (live_q[c] != '0);
  end

  assign sweep = |sweep_want;

  // the sweep is reported a cycle late to keep the pick off the count adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
    end else begin
      drop_valid <= sweep;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep) begin
      drop_ctx   <= sweep_ctx;
      drop_count <= live_q[sweep_ctx];
    end
  end

endmodule
