module erm_pkt_rx
  import erm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input erm_ctl_t regs_all_ctl,
    input logic     all_rx_init_done,

    // receive stream
    input  line_t   s_axis_rx_tdata,
    input  keep_t   s_axis_rx_tkeep,
    input  logic    s_axis_rx_tlast,
    input  handle_t s_axis_rx_tuser,
    input  logic    s_axis_rx_tvalid,
    output logic    s_axis_rx_tready,

    // communicator state, answer one cycle after the request
    output logic         rx_comm_rd_valid,
    output comm_id_t     rx_comm_rd_comm,
    input  erm_comm_rx_t comm_rx_rsp,

    // live contexts
    input erm_ctx_key_t [N_CTX-1:0] seq_rx_ctx_keys,

    // classified packets to the match pipeline
    output logic         rx_uxp_beat_valid,
    input  logic         uxp_rx_beat_ready,
    output erm_rx_beat_t rx_uxp_beat,

    // abort answers and received aborts
    output logic            rx_tx_ctl_valid,
    input  logic            tx_rx_ctl_ready,
    output erm_ctl_pkt_t    rx_tx_ctl,
    output erm_peer_abort_t rx_seq_abort,

    output erm_cnt_evt_t rx_cnt_evt
);

endmodule
