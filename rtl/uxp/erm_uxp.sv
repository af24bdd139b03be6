module erm_uxp
  import erm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input erm_ctl_t regs_all_ctl,

    // posts from the sequencer
    input  logic          seq_uxp_post_valid,
    output logic          uxp_seq_post_ready,
    input  erm_post_t     seq_uxp_post,
    output logic          uxp_seq_pair_done_valid,
    output erm_dma_done_t uxp_seq_pair_done,
    input  logic          seq_uxp_kill_valid,
    input  ctx_id_t       seq_uxp_kill_ctx,
    output logic          uxp_seq_killed_valid,
    output ctx_id_t       uxp_seq_killed_ctx,
    output erm_abort_t    uxp_seq_abort,

    // received packets
    input  logic         rx_uxp_beat_valid,
    output logic         uxp_rx_beat_ready,
    input  erm_rx_beat_t rx_uxp_beat,

    // combine path
    output logic          uxp_cmb_beat_valid,
    input  logic          cmb_uxp_beat_ready,
    output erm_cmb_beat_t uxp_cmb_beat,
    input  logic          cmb_uxp_done_valid,
    input  erm_dma_done_t cmb_uxp_done,
    input  logic          cmb_uxp_drained_valid,
    input  ctx_id_t       cmb_uxp_drained_ctx,
    input  logic          dma_uxp_hostwr_done_valid,
    input  erm_dma_done_t dma_uxp_hostwr_done,

    // sends and retries
    output logic          uxp_tx_send_valid,
    input  logic          tx_uxp_send_ready,
    output erm_send_t     uxp_tx_send,
    input  logic          tx_uxp_send_done_valid,
    input  erm_dma_done_t tx_uxp_send_done,
    output logic          uxp_tx_ctl_valid,
    input  logic          tx_uxp_ctl_ready,
    output erm_ctl_pkt_t  uxp_tx_ctl,

    // communicator events
    input  logic     comm_all_destroy_valid,
    input  comm_id_t comm_all_destroy_comm,
    output logic     uxp_comm_user_valid,
    output logic     uxp_comm_user_inc,
    output comm_id_t uxp_comm_user_comm,
    output gen_t     uxp_comm_user_gen,

    output erm_cnt_evt_t uxp_cnt_evt,
    output logic         uxp_all_init_done
);

endmodule
