module erm_comm_table
  import erm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input erm_ctl_t regs_all_ctl,

    // register commands
    input  logic          regs_comm_cmd_valid,
    output logic          comm_regs_cmd_ready,
    input  erm_comm_cmd_t regs_comm_cmd,
    output logic          comm_regs_cmd_done,
    output logic          comm_cnt_clear_valid,
    output comm_id_t      comm_cnt_clear_comm,

    // admission lookup
    input  logic          seq_comm_rd_valid,
    output logic          comm_seq_rd_ready,
    input  comm_id_t      seq_comm_rd_comm,
    output logic          comm_seq_rsp_valid,
    output erm_comm_rsp_t comm_seq_rsp,
    input  logic          seq_comm_admit_valid,
    input  comm_id_t      seq_comm_admit_comm,

    // commit at admission
    input  logic            seq_comm_commit_valid,
    output logic            comm_seq_commit_ready,
    input  erm_commit_req_t seq_comm_commit,
    output logic            comm_seq_commit_done,
    output commit_res_e     comm_seq_commit_res,

    // live users of a generation
    input logic     seq_comm_release_valid,
    input comm_id_t seq_comm_release_comm,
    input gen_t     seq_comm_release_gen,
    input logic     uxp_comm_user_valid,
    input logic     uxp_comm_user_inc,
    input comm_id_t uxp_comm_user_comm,
    input gen_t     uxp_comm_user_gen,

    // destroy broadcast
    output logic     comm_all_destroy_valid,
    output comm_id_t comm_all_destroy_comm,

    // receive classification, answer one cycle after the request
    input  logic         rx_comm_rd_valid,
    input  comm_id_t     rx_comm_rd_comm,
    output erm_comm_rx_t comm_rx_rsp
);

endmodule
