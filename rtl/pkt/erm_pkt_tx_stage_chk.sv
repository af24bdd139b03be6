// Destroy stage of the packet builder: a started send of an aborting context ends in time
module erm_pkt_tx_stage_chk
  import erm_pkg::*;
#(
    // a started packet of 128 payload lines and its header, with the transport accepting
    parameter int unsigned SEND_STAGE_CYCLES = 129
) (
    input logic clk,
    input logic rst_n,

    input logic m_axis_tx_tready,

    // only the abort flag of a key is looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_ctx_key_t [N_CTX-1:0] seq_tx_ctx_keys,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [N_CTX-1:0] tx_uxp_ctx_busy
);

  localparam int unsigned TIME_W = 16;

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    logic [TIME_W-1:0] time_q;

    // cycles with the transport accepting
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        time_q <= '0;
      end else if (!seq_tx_ctx_keys[c].aborting || !tx_uxp_ctx_busy[c]) begin
        time_q <= '0;
      end else if (m_axis_tx_tready && (time_q != '1)) begin
        time_q <= time_q + 1'b1;
      end
    end

    // The bit covers started sends only, so it falls within one packet's time of the abort.
    pkt_send_stage_bound :
    assert property (@(posedge clk) disable iff (!rst_n) time_q <= TIME_W'(SEND_STAGE_CYCLES + 2))
    else $error("pkt send stage: context %0d busy %0d accepting cycles after its abort", c, time_q);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
