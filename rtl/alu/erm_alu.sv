module erm_alu
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         cmb_alu_valid,
    input erm_alu_ctl_t cmb_alu_ctl,
    input line_t        cmb_alu_left,
    input line_t        cmb_alu_right,
    input erm_alu_tag_t cmb_alu_tag,

    output logic         alu_cmb_valid,
    output line_t        alu_cmb_result,
    output erm_alu_tag_t alu_cmb_tag
);

endmodule
