[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
!python3 shrink_pkg.py erm_pkg.sv erm_pkg_small.sv N_CTX=2 N_PAIRS=2
prove: read_slang erm_pkg_small.sv erm_rr_arb.sv erm_uxp_pairs.sv erm_uxp_pairs_prop.sv --top erm_uxp_pairs_prop
cover: read_slang erm_pkg_small.sv erm_rr_arb.sv erm_uxp_pairs.sv erm_uxp_pairs_prop.sv --top erm_uxp_pairs_prop
prep -top erm_uxp_pairs_prop

[files]
shrink_pkg.py
../../../rtl/pkg/erm_pkg.sv
../../../rtl/common/erm_rr_arb.sv
../../../rtl/uxp/erm_uxp_pairs.sv
erm_uxp_pairs_prop.sv
