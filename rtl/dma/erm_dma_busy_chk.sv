// Busy count assertions: a slot's counts stay in range
module erm_dma_busy_chk
  import erm_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] loads_q [N_CTX],
    input logic [7:0] writes_q[N_CTX],
    input logic [7:0] queued_q[N_CTX]
);

  // An end without its start wraps the count below zero to 255, so one bound catches an
  // underflow as well as more started work than the queues can hold.
  localparam logic [7:0] COUNT_MAX = 8'd128;

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        (loads_q[c] <= COUNT_MAX) && (writes_q[c] <= COUNT_MAX) && (queued_q[c] <= COUNT_MAX));
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
