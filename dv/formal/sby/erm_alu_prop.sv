// Proof harness for erm_alu: fixed latency and tag passthrough
module erm_alu_prop
  import erm_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         cmb_alu_valid,
    input erm_alu_ctl_t cmb_alu_ctl,
    input line_t        cmb_alu_left,
    input line_t        cmb_alu_right,
    input erm_alu_tag_t cmb_alu_tag
);

  // the result is not part of these properties
  // verilator lint_off UNUSEDSIGNAL
  logic         alu_cmb_valid;
  line_t        alu_cmb_result;
  // verilator lint_on UNUSEDSIGNAL
  erm_alu_tag_t alu_cmb_tag;

  erm_alu u_alu (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmb_alu_valid (cmb_alu_valid),
      .cmb_alu_ctl   (cmb_alu_ctl),
      .cmb_alu_left  (cmb_alu_left),
      .cmb_alu_right (cmb_alu_right),
      .cmb_alu_tag   (cmb_alu_tag),
      .alu_cmb_valid (alu_cmb_valid),
      .alu_cmb_result(alu_cmb_result),
      .alu_cmb_tag   (alu_cmb_tag)
  );

  // The proof starts from this flag's initial value, and disable iff samples
  // the asynchronous reset of the design.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // input valid and tag delayed by ALU_STAGES cycles
  logic [ALU_STAGES-1:0] valid_delay_q;
  erm_alu_tag_t [ALU_STAGES-1:0] tag_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_delay_q <= '0;
    end else begin
      valid_delay_q <= {valid_delay_q[ALU_STAGES-2:0], cmb_alu_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_delay_q <= {tag_delay_q[ALU_STAGES-2:0], cmb_alu_tag};
  end

  // a line leaves exactly ALU_STAGES cycles after it enters, with its own tag
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_cmb_valid == valid_delay_q[ALU_STAGES-1]);

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alu_cmb_valid || alu_cmb_tag == tag_delay_q[ALU_STAGES-1]);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      alu_cmb_valid && valid_delay_q[ALU_STAGES-2] && !valid_delay_q[ALU_STAGES-3]);

endmodule
