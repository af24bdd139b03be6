// Binds the narrowing unit assertions
bind erm_fp8_narrow erm_fp8_narrow_chk #(.TAG_W($bits(tag_t))) u_fp8_narrow_chk (.*);
