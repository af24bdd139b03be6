// Scratch bank arbitration checker
bind erm_scratch_banks erm_scratch_banks_chk u_banks_chk (.*);
