[tasks]
prove
kill
cover

[options]
prove: mode prove
prove: depth 6
kill: mode prove
kill: depth 6
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
kill: smtbmc bitwuzla
cover: smtbmc yices

[script]
!python3 shrink_pkg.py erm_pkg.sv erm_pkg_small.sv N_CTX=2 N_PAIRS=2 N_COMM=4 POOL_BLOCKS=4 POOL_LINES=32
prove: read_slang erm_pkg_small.sv erm_fifo.sv erm_ram_1r1w.sv erm_uxp_retry.sv erm_uxp_release.sv erm_uxp_match.sv erm_uxp_match_prop.sv --top erm_uxp_match_prop
cover: read_slang erm_pkg_small.sv erm_fifo.sv erm_ram_1r1w.sv erm_uxp_retry.sv erm_uxp_release.sv erm_uxp_match.sv erm_uxp_match_prop.sv --top erm_uxp_match_prop
kill: read_slang -D KILLS erm_pkg_small.sv erm_fifo.sv erm_ram_1r1w.sv erm_uxp_retry.sv erm_uxp_release.sv erm_uxp_match.sv erm_uxp_match_prop.sv --top erm_uxp_match_prop
prep -top erm_uxp_match_prop

[files]
shrink_pkg.py
../../../rtl/pkg/erm_pkg.sv
../../../rtl/common/erm_fifo.sv
../../../rtl/common/erm_ram_1r1w.sv
../../../rtl/uxp/erm_uxp_retry.sv
../../../rtl/uxp/erm_uxp_release.sv
../../../rtl/uxp/erm_uxp_match.sv
erm_uxp_match_prop.sv
