// Work per context slot, busy and dead. Each started load, write-back and host-write burst adds
// to its slot's started count and takes off again at its end, a write-back twice, once for its
// scratch reads and once for its last burst. Loads in the intake and closed host-write bursts
// waiting for AW are counted apart as queued work. From the cycle the slot's key shows
// aborting, its loads leave the busy bit, because their lines are dropped from then on, and
// its loads and queued work show as dead work until they have left, which keeps the slot from
// a new admission while its tag could come round again.
module erm_dma_busy
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // only the abort flag of a key is looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_ctx_key_t [N_CTX-1:0] ctx_keys,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic    load_queue_push_valid,
    input ctx_id_t load_queue_push_ctx,
    input logic    load_queue_pop_valid,
    input ctx_id_t load_queue_pop_ctx,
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

    input logic    hostwr_queue_push_valid,
    input ctx_id_t hostwr_queue_push_ctx,
    input logic    hostwr_queue_drop_valid,
    input ctx_id_t hostwr_queue_drop_ctx,
    input logic    hostwr_start_valid,
    input ctx_id_t hostwr_start_ctx,
    input logic    hostwr_end_valid,
    input ctx_id_t hostwr_end_ctx,

    output logic [N_CTX-1:0] dma_seq_ctx_busy,
    output logic [N_CTX-1:0] dma_seq_ctx_dead
);

  localparam int unsigned COUNT_W = 8;

  typedef logic [COUNT_W-1:0] count_t;

  count_t loads_q [N_CTX];
  count_t writes_q[N_CTX];
  count_t queued_q[N_CTX];

  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    count_t load_up;
    count_t load_down;
    count_t write_up;
    count_t write_down;
    count_t queue_up;
    count_t queue_down;

    assign load_up = count_t'(load_start_valid && (load_start_ctx == ctx_id_t'(c)));
    assign load_down = count_t'(load_end_valid && (load_end_ctx == ctx_id_t'(c)));
    assign write_up = (count_t'(wb_start_valid && (wb_start_ctx == ctx_id_t'(c))) << 1) +
        count_t'(hostwr_start_valid && (hostwr_start_ctx == ctx_id_t'(c)));
    assign write_down = count_t'(wb_read_end_valid && (wb_read_end_ctx == ctx_id_t'(c))) +
        count_t'(wb_retire_end_valid && (wb_retire_end_ctx == ctx_id_t'(c))) +
        count_t'(hostwr_end_valid && (hostwr_end_ctx == ctx_id_t'(c)));

    // a burst leaves its queue at its AW or at its drop
    assign queue_up = count_t'(load_queue_push_valid && (load_queue_push_ctx == ctx_id_t'(c))) +
        count_t'(hostwr_queue_push_valid && (hostwr_queue_push_ctx == ctx_id_t'(c)));
    assign queue_down = count_t'(load_queue_pop_valid && (load_queue_pop_ctx == ctx_id_t'(c))) +
        count_t'(hostwr_queue_drop_valid && (hostwr_queue_drop_ctx == ctx_id_t'(c))) +
        count_t'(hostwr_start_valid && (hostwr_start_ctx == ctx_id_t'(c)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loads_q[c]  <= '0;
        writes_q[c] <= '0;
        queued_q[c] <= '0;
      end else begin
        if ((load_up != '0) || (load_down != '0)) begin
          loads_q[c] <= loads_q[c] + load_up - load_down;
        end
        if ((write_up != '0) || (write_down != '0)) begin
          writes_q[c] <= writes_q[c] + write_up - write_down;
        end
        if ((queue_up != '0) || (queue_down != '0)) begin
          queued_q[c] <= queued_q[c] + queue_up - queue_down;
        end
      end
    end

    assign dma_seq_ctx_busy[c] = (writes_q[c] != '0) ||
        ((loads_q[c] != '0) && !ctx_keys[c].aborting);
    assign dma_seq_ctx_dead[c] = ctx_keys[c].aborting &&
        ((loads_q[c] != '0) || (queued_q[c] != '0));
  end

endmodule
