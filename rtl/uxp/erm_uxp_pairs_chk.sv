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
    input logic          [N_SLOTS-1:0] done_hot,
    input logic          [N_SLOTS-1:0] recv_wait_q,
    input logic          [N_SLOTS-1:0] owed_low_q,
    input logic          [N_SLOTS-1:0] owed_high_q,
    input logic          [N_SLOTS-1:0] pair_active,
    input logic                        done_valid,
    input erm_dma_done_t               done
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // pairs posted and not yet reported, and pairs of the context killed last cycle
  logic [N_SLOTS-1:0] live_q;
  logic [N_SLOTS-1:0] killed_q;
  logic [N_SLOTS-1:0] kill_hot;
  logic [N_SLOTS-1:0] report_hot;

  always_comb begin
    for (int s = 0; s < N_SLOTS; s++) begin
      kill_hot[s] = kill_valid && (s / N_PAIRS == int'(kill_ctx));
    end
    report_hot = done_valid ? (N_SLOTS'(1) << {done.ctx, done.pair}) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q   <= '0;
      killed_q <= '0;
    end else begin
      live_q   <= (live_q & ~report_hot & ~kill_hot) |
          (init_valid ? (N_SLOTS'(1) << {init_ctx, init_pair}) : '0);
      killed_q <= live_q & kill_hot;
    end
  end

  a_post_free_pair :
  assert property (init_valid |-> !live_q[{init_ctx, init_pair}]);

  a_done_once :
  assert property (done_valid |-> live_q[{done.ctx, done.pair}] || killed_q[{done.ctx, done.pair}]);

  a_done_owes_nothing :
  assert property (done_valid && !killed_q[{done.ctx, done.pair}] |->
      !recv_wait_q[{done.ctx, done.pair}] && !owed_low_q[{done.ctx, done.pair}] &&
      !owed_high_q[{done.ctx, done.pair}]);

  // no retry accepted for a pair being reported
  a_retry_not_at_pick :
  assert property (owe_valid |-> !done_hot[{owe_ctx, owe_pair}]);

  a_done_not_active :
  assert property (done_valid |-> !pair_active[{done.ctx, done.pair}]);

endmodule
