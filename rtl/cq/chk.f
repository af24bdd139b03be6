rtl/cq/erm_cq_writer_chk.sv
rtl/cq/erm_cq_writer_bind.sv
