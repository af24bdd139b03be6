// Operand fetch checker
bind erm_combine_operand erm_combine_operand_chk #(
    .OPERAND_LINES(OPERAND_LINES)
) u_operand_chk (.*);
