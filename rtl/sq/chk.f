rtl/sq/erm_sq_fetch_chk.sv
rtl/sq/erm_sq_fetch_bind.sv
