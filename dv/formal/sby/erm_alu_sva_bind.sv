// Binding of the reduction ALU simulation assertions, with lane 0 of each
// lane array standing for its array
`ifdef ERM_BUILD_AI
bind erm_alu erm_alu_sva u_alu_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmb_alu_valid(cmb_alu_valid),
    .cmb_alu_tag  (cmb_alu_tag),
    .alu_cmb_valid(alu_cmb_valid),
    .alu_cmb_tag  (alu_cmb_tag),
    .lane_enable  ({g_fp32[0].u_fadd.in_valid, g_ai.g_half[0].u_fadd.in_valid, 1'b0})
);
`else
bind erm_alu erm_alu_sva u_alu_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cmb_alu_valid(cmb_alu_valid),
    .cmb_alu_tag(cmb_alu_tag),
    .alu_cmb_valid(alu_cmb_valid),
    .alu_cmb_tag(alu_cmb_tag),
    .lane_enable({
      g_fp32[0].u_fadd.in_valid, g_hpc.g_fp64[0].u_fadd.in_valid, g_hpc.g_int[0].u_int.in_valid
    })
);
`endif
