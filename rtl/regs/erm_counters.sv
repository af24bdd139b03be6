module erm_counters
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // increment events, one per source and cycle
    input erm_cnt_evt_t rx_cnt_evt,
    input erm_cnt_evt_t uxp_cnt_evt,
    input erm_cnt_evt_t seq_cnt_evt,

    // clear of one communicator's counters at creation
    input logic     comm_cnt_clear_valid,
    input comm_id_t comm_cnt_clear_comm,

    // register read
    input  logic                 regs_cnt_rd_valid,
    output logic                 cnt_regs_rd_ready,
    input  comm_id_t             regs_cnt_rd_comm,
    input  cnt_idx_e             regs_cnt_rd_idx,
    output logic                 cnt_regs_rd_rsp_valid,
    output logic     [CNT_W-1:0] cnt_regs_rd_rsp_data,

    output logic cnt_all_init_done
);

endmodule
