// Dead-work count of a sequencer queue: an aborting context's queued work turns dead in time
module erm_seq_drop_count_chk
  import erm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic    [N_CTX-1:0] ctx_abort,
    input logic    [ PAGE_W:0] live_q   [N_CTX],
    input logic                sweep,
    input ctx_id_t             sweep_ctx
);

  localparam int unsigned TIME_W = 8;

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    logic [TIME_W-1:0] time_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        time_q <= '0;
      end else if (!ctx_abort[c] || (live_q[c] == '0)) begin
        time_q <= '0;
      end else if (time_q != '1) begin
        time_q <= time_q + 1'b1;
      end
    end

    // One aborting context is swept a cycle, so the wait is at most one cycle per context.
    seq_queue_sweep_bound :
    assert property (@(posedge clk) disable iff (!rst_n) time_q <= TIME_W'(N_CTX))
    else
      $error(
          "seq queue stage: context %0d keeps %0d live items %0d cycles after its abort",
          c,
          live_q[c],
          time_q
      );

    seq_queue_sweep_of_aborting :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep && (sweep_ctx == ctx_id_t'(c)) |-> ctx_abort[c]);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
