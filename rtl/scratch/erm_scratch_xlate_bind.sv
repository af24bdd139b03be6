// Scratch translation checker
bind erm_scratch_xlate erm_scratch_xlate_chk #(.READERS(READERS)) u_xlate_chk (.*);
