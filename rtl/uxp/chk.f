rtl/uxp/erm_uxp_chk.sv
rtl/uxp/erm_uxp_kill_chk.sv
rtl/uxp/erm_uxp_bind.sv
rtl/uxp/erm_uxp_pool_chk.sv
rtl/uxp/erm_uxp_pool_bind.sv
rtl/uxp/erm_uxp_pairs_chk.sv
rtl/uxp/erm_uxp_pairs_bind.sv
rtl/uxp/erm_uxp_match_chk.sv
rtl/uxp/erm_uxp_match_bind.sv
