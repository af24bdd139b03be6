module erm_combine
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // steered receive beats
    input  logic          uxp_cmb_beat_valid,
    output logic          cmb_uxp_beat_ready,
    input  erm_cmb_beat_t uxp_cmb_beat,

    // own operand, scratch read port A
    output logic          cmb_scr_rd_valid,
    input  logic          scr_cmb_rd_ready,
    output erm_scr_addr_t cmb_scr_rd_addr,
    input  logic          scr_cmb_rd_data_valid,
    input  line_t         scr_cmb_rd_data,

    // ALU
    output logic         cmb_alu_valid,
    output erm_alu_ctl_t cmb_alu_ctl,
    output line_t        cmb_alu_left,
    output line_t        cmb_alu_right,
    output erm_alu_tag_t cmb_alu_tag,
    input  logic         alu_cmb_valid,
    input  line_t        alu_cmb_result,
    input  erm_alu_tag_t alu_cmb_tag,

    // result write, never refused
    output logic        cmb_scr_wr_valid,
    output erm_scr_wr_t cmb_scr_wr,

    // received payload to host
    output logic             cmb_dma_hostwr_valid,
    input  logic             dma_cmb_hostwr_ready,
    output erm_hostwr_beat_t cmb_dma_hostwr,

    // events
    output logic          cmb_uxp_done_valid,
    output erm_dma_done_t cmb_uxp_done,
    output logic          cmb_uxp_drained_valid,
    output ctx_id_t       cmb_uxp_drained_ctx
);

endmodule
