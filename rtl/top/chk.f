rtl/top/erm_top_destroy_chk.sv
rtl/top/erm_top_destroy_bind.sv
