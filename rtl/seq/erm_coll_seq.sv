module erm_coll_seq
  import erm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input erm_ctl_t regs_all_ctl,

    // admission offer from the rings
    input  logic      sq_seq_cmd_valid,
    output logic      seq_sq_cmd_ready,
    input  erm_cmd_t  sq_seq_cmd,
    input  ring_id_t  sq_seq_ring,
    input  ring_idx_t sq_seq_head,
    output logic      seq_sq_result_valid,
    output ring_id_t  seq_sq_result_ring,
    output logic      seq_sq_result_taken,
    output npages_t   seq_sq_result_pages,
    output npages_t   seq_sq_free_pages,
    output logic      seq_sq_ctx_avail,

    // communicator table
    output logic            seq_comm_rd_valid,
    input  logic            comm_seq_rd_ready,
    output comm_id_t        seq_comm_rd_comm,
    input  logic            comm_seq_rsp_valid,
    input  erm_comm_rsp_t   comm_seq_rsp,
    output logic            seq_comm_admit_valid,
    output comm_id_t        seq_comm_admit_comm,
    output logic            seq_comm_commit_valid,
    input  logic            comm_seq_commit_ready,
    output erm_commit_req_t seq_comm_commit,
    input  logic            comm_seq_commit_done,
    input  commit_res_e     comm_seq_commit_res,
    output logic            seq_comm_release_valid,
    output comm_id_t        seq_comm_release_comm,
    output gen_t            seq_comm_release_gen,
    input  logic            comm_all_destroy_valid,
    input  comm_id_t        comm_all_destroy_comm,

    // scratch pages
    output logic          seq_scr_alloc_valid,
    input  logic          scr_seq_alloc_ready,
    output erm_page_req_t seq_scr_alloc,
    input  logic          scr_seq_alloc_done,
    output logic          seq_scr_free_valid,
    input  logic          scr_seq_free_ready,
    output erm_page_req_t seq_scr_free,
    input  logic          scr_seq_free_done,
    input  npages_t       scr_seq_free_pages,

    // loads and write-backs
    output logic          seq_dma_load_valid,
    input  logic          dma_seq_load_ready,
    output erm_load_req_t seq_dma_load,
    input  logic          dma_seq_load_done_valid,
    input  erm_dma_done_t dma_seq_load_done,
    output logic          seq_dma_wb_valid,
    input  logic          dma_seq_wb_ready,
    output erm_wb_req_t   seq_dma_wb,
    input  logic          dma_seq_wb_done_valid,
    input  erm_dma_done_t dma_seq_wb_done,

    // match pipeline
    output logic          seq_uxp_post_valid,
    input  logic          uxp_seq_post_ready,
    output erm_post_t     seq_uxp_post,
    input  logic          uxp_seq_pair_done_valid,
    input  erm_dma_done_t uxp_seq_pair_done,
    output logic          seq_uxp_kill_valid,
    output ctx_id_t       seq_uxp_kill_ctx,
    input  logic          uxp_seq_killed_valid,
    input  ctx_id_t       uxp_seq_killed_ctx,
    input  erm_abort_t    uxp_seq_abort,

    // abort packets to partners
    output logic         seq_tx_ctl_valid,
    input  logic         tx_seq_ctl_ready,
    output erm_ctl_pkt_t seq_tx_ctl,

    // receive steering keys and abort packets
    output erm_ctx_key_t    [N_CTX-1:0] seq_rx_ctx_keys,
    input  erm_peer_abort_t             rx_seq_abort,

    // completions
    output logic                    seq_cq_cpl_valid,
    output erm_cpl_req_t            seq_cq_cpl,
    input  logic         [N_CQ-1:0] cq_seq_ready,

    // watchdog
    output logic    seq_wd_start_valid,
    output ctx_id_t seq_wd_start_ctx,
    output logic    seq_wd_stop_valid,
    output ctx_id_t seq_wd_stop_ctx,
    output logic    seq_wd_progress_valid,
    output ctx_id_t seq_wd_progress_ctx,
    input  logic    wd_seq_expire_valid,
    input  ctx_id_t wd_seq_expire_ctx,
    output logic    seq_wd_expire_ready,

    // counters and status
    output erm_cnt_evt_t           seq_cnt_evt,
    output logic                   seq_regs_idle,
    output logic         [CTX_W:0] seq_regs_live_count
);

endmodule
