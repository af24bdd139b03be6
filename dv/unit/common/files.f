rtl/pkg/erm_pkg.sv
rtl/common/erm_fifo.sv
dv/unit/common/tb_fifo.sv
