module erm_sq_fetch
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // settings and doorbells
    input  erm_ctl_t                  regs_all_ctl,
    input  erm_sq_cfg_t [N_RINGS-1:0] regs_sq_cfg,
    input  erm_db_t                   regs_sq_db,
    output ring_idx_t   [N_RINGS-1:0] sq_regs_head,
    input  logic                      all_sq_init_done,

    // command fetch reads
    output logic            sq_dma_fetch_valid,
    input  logic            dma_sq_fetch_ready,
    output erm_fetch_req_t  sq_dma_fetch,
    input  logic            dma_sq_beat_valid,
    output logic            sq_dma_beat_ready,
    input  erm_fetch_beat_t dma_sq_beat,

    // admission offer and result
    output logic      sq_seq_cmd_valid,
    input  logic      seq_sq_cmd_ready,
    output erm_cmd_t  sq_seq_cmd,
    output ring_id_t  sq_seq_ring,
    output ring_idx_t sq_seq_head,
    input  logic      seq_sq_result_valid,
    input  ring_id_t  seq_sq_result_ring,
    input  logic      seq_sq_result_taken,
    input  npages_t   seq_sq_result_pages,
    input  npages_t   seq_sq_free_pages,
    input  logic      seq_sq_ctx_avail
);

endmodule
