// Simulation assertions for erm_alu, the same properties as its proof
module erm_alu_sva
  import erm_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               cmb_alu_valid,
    input erm_alu_tag_t       cmb_alu_tag,
    input logic               alu_cmb_valid,
    input erm_alu_tag_t       alu_cmb_tag,
    input logic         [2:0] lane_enable
);

  // a line leaves exactly ALU_STAGES cycles after it enters, with its own tag
  a_latency_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmb_alu_valid |-> ##ALU_STAGES alu_cmb_valid);

  a_latency_back :
  assert property (@(posedge clk) disable iff (!rst_n) alu_cmb_valid |-> $past(
      cmb_alu_valid, ALU_STAGES
  ));

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmb_alu_valid |-> ##ALU_STAGES alu_cmb_tag == $past(
      cmb_alu_tag, ALU_STAGES
  ));

  // Only the lane array of the line's format is enabled, and only for a valid
  // line. The ports cannot show this, as idle lanes hold stale values.
  a_lane_enable_valid :
  assert property (@(posedge clk) disable iff (!rst_n) lane_enable != '0 |-> cmb_alu_valid);

  a_lane_enable_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_enable));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) alu_cmb_valid && $past(alu_cmb_valid));

endmodule
