// Destroy stage of the match pipeline: a kill is reported in time once no started send holds it
module erm_uxp_kill_chk
  import erm_pkg::*;
#(
    // drain beat through the write pipeline, busy bit seen clear, one report a cycle
    parameter int unsigned KILL_STAGE_CYCLES = 12 + 4 + N_CTX
) (
    input logic             clk,
    input logic             rst_n,
    input logic [N_CTX-1:0] killing_q,
    input logic [N_CTX-1:0] tx_busy_q,
    input logic [N_CTX-1:0] drained_q,
    input logic [N_CTX-1:0] ctx_pool_busy
);

  localparam int unsigned TIME_W = 16;

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    logic [TIME_W-1:0] time_q;

    // cycles of the kill that no started send of the context accounts for
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        time_q <= '0;
      end else if (!killing_q[c]) begin
        time_q <= '0;
      end else if (!tx_busy_q[c] && (time_q != '1)) begin
        time_q <= time_q + 1'b1;
      end
    end

    uxp_kill_stage_bound :
    assert property (@(posedge clk) disable iff (!rst_n) time_q != TIME_W'(KILL_STAGE_CYCLES + 1))
    else
      $error(
          "uxp kill stage: context %0d not killed %0d cycles after its kill, drain back %0d, pool entries left %0d",
          c,
          time_q,
          drained_q[c],
          ctx_pool_busy[c]
      );
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
