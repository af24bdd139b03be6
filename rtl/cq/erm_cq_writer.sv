module erm_cq_writer
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // settings and head doorbells
    input  erm_cq_cfg_t [N_CQ-1:0] regs_cq_cfg,
    input  erm_db_t                regs_cq_db,
    output ring_idx_t   [N_CQ-1:0] cq_regs_tail,

    // completions, accepted whenever the queue's ready bit is set
    input  logic                    seq_cq_cpl_valid,
    input  erm_cpl_req_t            seq_cq_cpl,
    output logic         [N_CQ-1:0] cq_seq_ready,

    // entry writes
    output logic           cq_dma_wr_valid,
    input  logic           dma_cq_wr_ready,
    output erm_cplwr_req_t cq_dma_wr,
    input  logic           dma_cq_wr_done,

    output logic [N_CQ-1:0] irq
);

endmodule
