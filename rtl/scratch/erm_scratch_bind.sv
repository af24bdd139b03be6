// Scratch manager port checker
bind erm_scratch erm_scratch_chk u_scratch_chk (.*);
