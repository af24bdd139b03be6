[tasks]
ctx
pages
cover

[options]
ctx: mode prove
ctx: depth 3
pages: mode prove
pages: depth 4
cover: mode cover
cover: depth 20

[engines]
ctx: smtbmc yices
pages: smtbmc bitwuzla
cover: smtbmc yices

[script]
!python3 shrink_pkg.py erm_pkg.sv erm_pkg_small.sv N_CTX=4
ctx: read_slang erm_pkg_small.sv erm_fifo.sv erm_rr_arb.sv erm_seq_ctx.sv erm_seq_ctx_prop.sv --top erm_seq_ctx_prop
cover: read_slang erm_pkg_small.sv erm_fifo.sv erm_rr_arb.sv erm_seq_ctx.sv erm_seq_ctx_prop.sv --top erm_seq_ctx_prop
pages: read_slang -D PAGES erm_pkg_small.sv erm_fifo.sv erm_rr_arb.sv erm_seq_ctx.sv erm_seq_ctx_prop.sv --top erm_seq_ctx_prop
prep -top erm_seq_ctx_prop

[files]
shrink_pkg.py
../../../rtl/pkg/erm_pkg.sv
../../../rtl/common/erm_fifo.sv
../../../rtl/common/erm_rr_arb.sv
../../../rtl/seq/erm_seq_ctx.sv
erm_seq_ctx_prop.sv
