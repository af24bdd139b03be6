[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 14

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
!python3 shrink_pkg.py erm_pkg.sv erm_pkg_small.sv N_CTX=2 N_COMM=4 POOL_BLOCKS=4 POOL_LINES=32
prove: read_slang erm_pkg_small.sv erm_fifo.sv erm_ram_1p.sv erm_uxp_pool.sv erm_uxp_pool_prop.sv --top erm_uxp_pool_prop
cover: read_slang erm_pkg_small.sv erm_fifo.sv erm_ram_1p.sv erm_uxp_pool.sv erm_uxp_pool_prop.sv --top erm_uxp_pool_prop
prep -top erm_uxp_pool_prop

[files]
shrink_pkg.py
../../../rtl/pkg/erm_pkg.sv
../../../rtl/common/erm_fifo.sv
../../../rtl/common/erm_ram_1p.sv
../../../rtl/uxp/erm_uxp_pool.sv
erm_uxp_pool_prop.sv
