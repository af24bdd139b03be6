// Binding of the reduction ALU simulation assertions
bind erm_alu erm_alu_sva u_alu_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmb_alu_valid(cmb_alu_valid),
    .cmb_alu_tag  (cmb_alu_tag),
    .alu_cmb_valid(alu_cmb_valid),
    .alu_cmb_tag  (alu_cmb_tag)
);
