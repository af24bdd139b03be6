module erm_regs
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // settings
    output erm_ctl_t                  regs_all_ctl,
    output erm_sq_cfg_t [N_RINGS-1:0] regs_sq_cfg,
    output erm_db_t                   regs_sq_db,
    input  ring_idx_t   [N_RINGS-1:0] sq_regs_head,
    output erm_cq_cfg_t [   N_CQ-1:0] regs_cq_cfg,
    output erm_db_t                   regs_cq_db,
    input  ring_idx_t   [   N_CQ-1:0] cq_regs_tail,

    // communicator register commands
    output logic          regs_comm_cmd_valid,
    input  logic          comm_regs_cmd_ready,
    output erm_comm_cmd_t regs_comm_cmd,
    input  logic          comm_regs_cmd_done,

    // counter window
    output logic                 regs_cnt_rd_valid,
    input  logic                 cnt_regs_rd_ready,
    output comm_id_t             regs_cnt_rd_comm,
    output cnt_idx_e             regs_cnt_rd_idx,
    input  logic                 cnt_regs_rd_rsp_valid,
    input  logic     [CNT_W-1:0] cnt_regs_rd_rsp_data,

    // status
    input logic           all_regs_init_done,
    input logic           seq_regs_idle,
    input logic [CTX_W:0] seq_regs_live_count
);

endmodule
