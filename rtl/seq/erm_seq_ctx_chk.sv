// Assertions of the context table: no context given twice, pages back before reuse, destroy time
module erm_seq_ctx_chk
  import erm_pkg::*;
#(
    // a destroy ends within this many cycles of the later of its abort and its last DMA work
    parameter int unsigned DESTROY_BOUND_CYCLES = 512
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      admit_valid,
    input ctx_id_t                   admit_ctx,
    input npages_t                   admit_pages,
    input logic          [N_CTX-1:0] is_free,
    input logic          [N_CTX-1:0] in_notice,
    input logic                      free_ctx_valid,
    input erm_ctx_key_t  [N_CTX-1:0] keys_q,
    input logic                      alloc_done_valid,
    input ctx_id_t                   alloc_done_ctx,
    input logic                      scr_seq_alloc_done,
    input logic                      seq_scr_free_valid,
    input logic                      scr_seq_free_ready,
    // only the context of a release is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_page_req_t             seq_scr_free,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      free_done_valid,
    input ctx_id_t                   free_done_ctx,
    input logic                      scr_seq_free_done,
    input logic                      cpl_done_valid,
    input ctx_id_t                   cpl_done_ctx,
    input logic          [  CTX_W:0] seq_regs_live_count,
    input logic          [N_CTX-1:0] ctx_abort,
    input logic          [N_CTX-1:0] dma_seq_ctx_busy,
    input cq_id_t                    cq_q               [N_CTX],
    input logic          [ N_CQ-1:0] cq_seq_ready
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic free_fire;
  assign free_fire = seq_scr_free_valid && scr_seq_free_ready;

  // pages held and releases in flight, as the scratch manager sees them
  logic [N_CTX-1:0] pages_held_q;
  logic [N_CTX-1:0] free_sent_q;
  logic [N_CTX-1:0] ended_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pages_held_q <= '0;
      free_sent_q  <= '0;
      ended_q      <= '0;
    end else begin
      if (cpl_done_valid) begin
        ended_q[cpl_done_ctx] <= 1'b1;
      end
      if (alloc_done_valid && scr_seq_alloc_done) begin
        pages_held_q[alloc_done_ctx] <= 1'b1;
      end
      if (free_done_valid && scr_seq_free_done) begin
        pages_held_q[free_done_ctx] <= 1'b0;
        free_sent_q[free_done_ctx]  <= 1'b0;
      end
      if (free_fire) begin
        free_sent_q[seq_scr_free.ctx] <= 1'b1;
      end
    end
  end

  // The free context is registered, so it is stale in the cycle after an
  // admission. Admission never runs two cycles in a row, which the proof assumes.
  a_admit_apart :
  assert property (admit_valid |=> !admit_valid);

  a_admit_free_ctx :
  assert property (admit_valid |-> free_ctx_valid && is_free[admit_ctx] && !keys_q[admit_ctx].valid);

  a_key_while_live :
  assert property (cpl_done_valid |-> keys_q[cpl_done_ctx].valid);

  // a context that only owes abort packets is not live
  a_live_count :
  assert property (1'b1 |=> seq_regs_live_count == (CTX_W + 1)'(N_CTX - $countones(
      $past(is_free | in_notice)
  )));

  // pages, never 0 because a collective takes at least two chunk buffers
  a_some_pages :
  assert property (admit_valid |-> admit_pages != '0);

  a_free_holds_pages :
  assert property (free_fire |-> pages_held_q[seq_scr_free.ctx] && !free_sent_q[seq_scr_free.ctx]);

  a_pages_back_before_reuse :
  assert property (cpl_done_valid |-> !pages_held_q[cpl_done_ctx] && !free_sent_q[cpl_done_ctx]);

  c_reuse :
  cover property (admit_valid && ended_q[admit_ctx]);

  // Destroy time of every aborted context: from the later of its abort and the
  // fall of its DMA busy bit to its completion, which follows its pages back.
  // Cycles that the completion waits for room in its queue do not count.
  localparam int unsigned DESTROY_W = $clog2(DESTROY_BOUND_CYCLES) + 2;

  for (genvar c = 0; c < N_CTX; c++) begin : g_destroy
    logic [DESTROY_W-1:0] time_q;
    logic running_q;
    logic finished_q;
    logic pages_back_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        time_q       <= '0;
        running_q    <= 1'b0;
        finished_q   <= 1'b0;
        pages_back_q <= 1'b0;
      end else if (admit_valid && (admit_ctx == ctx_id_t'(c))) begin
        time_q       <= '0;
        running_q    <= 1'b0;
        finished_q   <= 1'b0;
        pages_back_q <= 1'b0;
      end else begin
        if (ctx_abort[c] && !finished_q) begin
          running_q <= 1'b1;
        end
        if (cpl_done_valid && (cpl_done_ctx == ctx_id_t'(c))) begin
          running_q  <= 1'b0;
          finished_q <= 1'b1;
        end
        if (free_done_valid && scr_seq_free_done && (free_done_ctx == ctx_id_t'(c))) begin
          pages_back_q <= 1'b1;
        end
        if (dma_seq_ctx_busy[c] || !running_q) begin
          time_q <= '0;
        end else if (!(pages_back_q && !cq_seq_ready[cq_q[c]]) && (time_q != '1)) begin
          time_q <= time_q + 1'b1;
        end
      end
    end

    a_destroy_bound :
    assert property (time_q <= DESTROY_W'(DESTROY_BOUND_CYCLES));
  end

endmodule
