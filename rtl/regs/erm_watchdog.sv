module erm_watchdog
  import erm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input erm_ctl_t regs_all_ctl,

    input logic    seq_wd_start_valid,
    input ctx_id_t seq_wd_start_ctx,
    input logic    seq_wd_stop_valid,
    input ctx_id_t seq_wd_stop_ctx,
    input logic    seq_wd_progress_valid,
    input ctx_id_t seq_wd_progress_ctx,

    output logic    wd_seq_expire_valid,
    output ctx_id_t wd_seq_expire_ctx,
    input  logic    seq_wd_expire_ready
);

endmodule
