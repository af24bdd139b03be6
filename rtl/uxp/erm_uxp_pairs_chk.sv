// Assertions of the pair state: every posted pair reported done once, with nothing owed
module erm_uxp_pairs_chk
  import erm_pkg::*;
#(
    localparam int unsigned N_SLOTS = N_CTX * N_PAIRS
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        init_valid,
    input ctx_id_t                     init_ctx,
    input pair_id_t                    init_pair,
    input logic                        owe_valid,
    input ctx_id_t                     owe_ctx,
    input pair_id_t                    owe_pair,
    input logic                        kill_valid,
    input ctx_id_t                     kill_ctx,
    input logic          [N_SLOTS-1:0] recv_wait_next,
    input logic          [N_SLOTS-1:0] owed_low_next,
    input logic          [N_SLOTS-1:0] owed_high_next,
    input logic          [N_SLOTS-1:0] pair_active,
    input logic          [  N_CTX-1:0] summary_q,
    input logic          [  N_CTX-1:0] grant,
    input ctx_id_t                     grant_ctx,
    input logic                        grant_valid,
    input logic                        done_valid,
    input erm_dma_done_t               done
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // pairs posted and not yet reported, and last cycle's retry
  logic [N_SLOTS-1:0] live_q;
  logic [N_SLOTS-1:0] kill_hot;
  logic [N_SLOTS-1:0] report_hot;
  logic retry_valid_q;
  ctx_id_t retry_ctx_q;
  pair_id_t retry_pair_q;

  always_comb begin
    for (int s = 0; s < N_SLOTS; s++) begin
      kill_hot[s] = kill_valid && (s / N_PAIRS == int'(kill_ctx));
    end
    report_hot = done_valid ? (N_SLOTS'(1) << {done.ctx, done.pair}) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      retry_valid_q <= 1'b0;
      retry_ctx_q <= '0;
      retry_pair_q <= '0;
    end else begin
      retry_valid_q <= owe_valid;
      retry_ctx_q <= owe_ctx;
      retry_pair_q <= owe_pair;
      live_q   <= (live_q & ~report_hot & ~kill_hot) |
          (init_valid ? (N_SLOTS'(1) << {init_ctx, init_pair}) : '0);
    end
  end

  a_post_free_pair :
  assert property (init_valid |-> !live_q[{init_ctx, init_pair}]);

  // no done for a pair reported or killed before
  a_done_once :
  assert property (done_valid |-> live_q[{done.ctx, done.pair}]);

  // The state takes the events a cycle late, so the pair's events up to the done are those in
  // the state as the registered events leave it.
  a_done_owes_nothing :
  assert property (done_valid |->
      !recv_wait_next[{done.ctx, done.pair}] && !owed_low_next[{done.ctx, done.pair}] &&
      !owed_high_next[{done.ctx, done.pair}]);

  // A retry is accepted only for a posted pair whose done has not gone out, and a retry in the
  // cycle its pair is chosen keeps the pair from the next report.
  a_retry_live :
  assert property (owe_valid |-> live_q[{owe_ctx, owe_pair}] && !report_hot[{owe_ctx, owe_pair}]);

  a_retry_not_at_pick :
  assert property (retry_valid_q && done_valid |->
      !(done.ctx == retry_ctx_q && done.pair == retry_pair_q));

  // the matcher sees exactly the posted pairs whose done has not gone out
  a_active_live :
  assert property (pair_active == (live_q & ~report_hot));

  // context choice: one requester granted, with its index
  a_grant_one :
  assert property (grant_valid |-> $onehot(
      grant
  ) && (grant & ~summary_q) == '0 && grant[grant_ctx]);

  a_grant_when_asked :
  assert property (grant_valid == (summary_q != '0));

  a_done_not_active :
  assert property (done_valid |-> !pair_active[{done.ctx, done.pair}]);

endmodule
