// Binds the widening unit assertions
bind erm_fp8_widen erm_fp8_widen_chk #(.TAG_W($bits(tag_t))) u_fp8_widen_chk (.*);
