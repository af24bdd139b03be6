// Checker binding for the reduction ALU
bind erm_alu erm_alu_chk u_alu_chk (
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
