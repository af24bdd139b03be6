// Started work per context. Each started load, write-back and host-write burst adds to its
// context's count and takes off again at its end, a write-back twice, once for its scratch reads
// and once for its last burst. The ends come a cycle after the done events they follow, so a
// context's bit falls no earlier than the cycle after its last done event.
module erm_dma_busy
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    load_start_valid,
    input ctx_id_t load_start_ctx,
    input logic    load_end_valid,
    input ctx_id_t load_end_ctx,

    input logic    wb_start_valid,
    input ctx_id_t wb_start_ctx,
    input logic    wb_read_end_valid,
    input ctx_id_t wb_read_end_ctx,
    input logic    wb_retire_end_valid,
    input ctx_id_t wb_retire_end_ctx,

    input logic    hostwr_start_valid,
    input ctx_id_t hostwr_start_ctx,
    input logic    hostwr_end_valid,
    input ctx_id_t hostwr_end_ctx,

    output logic [N_CTX-1:0] dma_seq_ctx_busy
);

  localparam int unsigned COUNT_W = 8;

  typedef logic [COUNT_W-1:0] count_t;

  count_t count_q[N_CTX];

  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    count_t up;
    count_t down;

    assign up = count_t'(load_start_valid && (load_start_ctx == ctx_id_t'(c))) +
        (count_t'(wb_start_valid && (wb_start_ctx == ctx_id_t'(c))) << 1) +
        count_t'(hostwr_start_valid && (hostwr_start_ctx == ctx_id_t'(c)));
    assign down = count_t'(load_end_valid && (load_end_ctx == ctx_id_t'(c))) +
        count_t'(wb_read_end_valid && (wb_read_end_ctx == ctx_id_t'(c))) +
        count_t'(wb_retire_end_valid && (wb_retire_end_ctx == ctx_id_t'(c))) +
        count_t'(hostwr_end_valid && (hostwr_end_ctx == ctx_id_t'(c)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[c] <= '0;
      end else if ((up != '0) || (down != '0)) begin
        count_q[c] <= count_q[c] + up - down;
      end
    end

    assign dma_seq_ctx_busy[c] = (count_q[c] != '0);
  end

endmodule
