+incdir+dv/tb
rtl/pkg/erm_pkg.sv
dv/tb/tb_ctl_if.sv
dv/tb/tb_axi_if.sv
dv/tb/tb_axil_if.sv
dv/tb/tb_axis_if.sv
dv/tb/tb_probe_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_selftest.sv
