// Behavioural ALU for the combine tests: lane-wise INT32 sum with the fixed ALU latency
module tb_alu_sum
  import erm_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         cmb_alu_valid,
    input  line_t        cmb_alu_left,
    input  line_t        cmb_alu_right,
    input  erm_alu_tag_t cmb_alu_tag,
    output logic         alu_cmb_valid,
    output line_t        alu_cmb_result,
    output erm_alu_tag_t alu_cmb_tag
);

  logic         [ALU_STAGES-1:0] valid_q;
  line_t                         result_q[ALU_STAGES];
  erm_alu_tag_t                  tag_q   [ALU_STAGES];

  function automatic line_t lane_sum(line_t left, line_t right);
    line_t sum;
    for (int i = 0; i < DATA_W / 32; i++) sum[i*32+:32] = left[i*32+:32] + right[i*32+:32];
    return sum;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ALU_STAGES-2:0], cmb_alu_valid};
      result_q[0] <= lane_sum(cmb_alu_left, cmb_alu_right);
      tag_q[0] <= cmb_alu_tag;
      for (int i = 1; i < ALU_STAGES; i++) begin
        result_q[i] <= result_q[i-1];
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  assign alu_cmb_valid  = valid_q[ALU_STAGES-1];
  assign alu_cmb_result = result_q[ALU_STAGES-1];
  assign alu_cmb_tag    = tag_q[ALU_STAGES-1];

endmodule
