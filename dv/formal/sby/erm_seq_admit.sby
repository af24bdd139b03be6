[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
!python3 shrink_pkg.py erm_pkg.sv erm_pkg_small.sv N_CTX=4
read_slang erm_pkg_small.sv erm_seq_admit.sv erm_seq_admit_prop.sv --top erm_seq_admit_prop
prep -top erm_seq_admit_prop

[files]
shrink_pkg.py
../../../rtl/pkg/erm_pkg.sv
../../../rtl/seq/erm_seq_admit.sv
erm_seq_admit_prop.sv
