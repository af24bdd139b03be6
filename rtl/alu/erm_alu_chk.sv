// Assertions on the reduction ALU ports
module erm_alu_chk
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         cmb_alu_valid,
    input erm_alu_ctl_t cmb_alu_ctl,
    input line_t        cmb_alu_left,
    input line_t        cmb_alu_right,
    input erm_alu_tag_t cmb_alu_tag,

    input logic         alu_cmb_valid,
    input line_t        alu_cmb_result,
    input erm_alu_tag_t alu_cmb_tag
);

  // SYNCASYNCNET is waived because disable iff samples rst_n, which the ALU
  // also uses as its asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  logic  in_supported;
  logic  in_bitwise;
  logic  in_known;
  line_t bitwise_expected;
  assign in_supported = build_supports(cmb_alu_ctl.dtype, cmb_alu_ctl.op);
  assign in_bitwise = in_supported && (cmb_alu_ctl.op inside {OP_BAND, OP_BOR, OP_BXOR});
  assign in_known = !$isunknown({cmb_alu_ctl, cmb_alu_left, cmb_alu_right});

  always_comb begin
    case (cmb_alu_ctl.op)
      OP_BAND: bitwise_expected = cmb_alu_left & cmb_alu_right;
      OP_BOR:  bitwise_expected = cmb_alu_left | cmb_alu_right;
      default: bitwise_expected = cmb_alu_left ^ cmb_alu_right;
    endcase
  end

  // fixed latency, no stall
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(alu_cmb_valid));

  a_latency_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmb_alu_valid |-> ##ALU_STAGES alu_cmb_valid);

  a_latency_back :
  assert property (@(posedge clk) disable iff (!rst_n) alu_cmb_valid |-> $past(
      cmb_alu_valid, ALU_STAGES
  ));

  // tag travels unchanged
  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmb_alu_valid |-> ##ALU_STAGES alu_cmb_tag == $past(
      cmb_alu_tag, ALU_STAGES
  ));

  // what the build lacks gives zero
  a_unsupported_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmb_alu_valid && !in_supported |-> ##ALU_STAGES alu_cmb_result == '0);

  // bitwise operations are exact
  a_bitwise :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmb_alu_valid && in_bitwise |-> ##ALU_STAGES
      alu_cmb_result == $past(
      bitwise_expected, ALU_STAGES
  ));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmb_alu_valid && in_known |-> ##ALU_STAGES !$isunknown(
      alu_cmb_result
  ));

endmodule
