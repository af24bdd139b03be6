rtl/uxp/erm_uxp_chk.sv
rtl/uxp/erm_uxp_bind.sv
