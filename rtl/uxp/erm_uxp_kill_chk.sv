// Destroy stage of the match pipeline: a kill is reported in time once no started send holds it
module erm_uxp_kill_chk
  import erm_pkg::*;
#(
    // refused cycles, the rest of one packet, the cycle the path comes free, the other drains
    parameter int unsigned DRAIN_TURN_CYCLES = 4 + ((1 << (CHUNK_BYTES_W - 1)) >> BYTE_OFF_W) + 1 + 1 +
        N_CTX,
    // the turn, drain beat through the write pipeline, busy bit seen clear, one report a cycle
    parameter int unsigned KILL_STAGE_CYCLES = DRAIN_TURN_CYCLES + 12 + 4 + N_CTX
) (
    input logic             clk,
    input logic             rst_n,
    input logic [N_CTX-1:0] killing_q,
    input logic [N_CTX-1:0] tx_busy_q,
    input logic [N_CTX-1:0] drained_q,
    input logic [N_CTX-1:0] ctx_pool_busy,
    input logic [N_CTX-1:0] drain_request_q,
    input logic [N_CTX-1:0] drain_sent_hot,
    input logic             cmb_room,
    input logic [      1:0] owner_q,
    input logic             steer_pop
);

  localparam int unsigned TIME_W = 16;
  localparam logic [1:0] OWNER_STEER = 2'd1;

  // Cycles in which the combine queue is full, or RX has no beat for the receive that holds the
  // path, depend on the host and the transport and are left out of the drain's turn.
  logic outside_wait;

  assign outside_wait = !cmb_room || ((owner_q == OWNER_STEER) && !steer_pop);

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    logic [TIME_W-1:0] time_q;
    logic [TIME_W-1:0] turn_q;

    // cycles of the kill that no started send of the context accounts for
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        time_q <= '0;
      end else if (!killing_q[c]) begin
        time_q <= '0;
      end else if (!tx_busy_q[c] && !(drain_request_q[c] && outside_wait) && (time_q != '1)) begin
        time_q <= time_q + 1'b1;
      end
    end

    // cycles from the drain request to the drain beat on the combine path
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_q <= '0;
      end else if (!drain_request_q[c] || drain_sent_hot[c]) begin
        turn_q <= '0;
      end else if (!outside_wait && (turn_q != '1)) begin
        turn_q <= turn_q + 1'b1;
      end
    end

    uxp_drain_turn_bound :
    assert property (@(posedge clk) disable iff (!rst_n) turn_q != TIME_W'(DRAIN_TURN_CYCLES + 1))
    else
      $error(
          "uxp drain turn: context %0d drain beat not on the combine path %0d cycles after its kill",
          c,
          turn_q
      );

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
