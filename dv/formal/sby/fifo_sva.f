rtl/common/erm_fifo.sv
dv/formal/sby/erm_fifo_sva.sv
dv/formal/sby/erm_fifo_sva_bind.sv
dv/formal/sby/tb_fifo_sva.sv
