[tasks]
pages
busy_map
any_pages
cover

[options]
pages: mode prove
pages: depth 3
busy_map: mode prove
busy_map: depth 3
any_pages: mode prove
any_pages: depth 3
cover: mode cover
cover: depth 20

[engines]
pages: smtbmc bitwuzla
busy_map: smtbmc bitwuzla
any_pages: smtbmc bitwuzla
cover: smtbmc yices

[script]
!python3 shrink_pkg.py erm_pkg.sv erm_pkg_small.sv N_CTX=2 SCRATCH_LINES=32
pages: read_slang -D NO_TRANSLATIONS erm_pkg_small.sv erm_fifo.sv erm_rr_arb.sv erm_ram_1p.sv erm_scratch_freelist.sv erm_scratch_xlate.sv erm_scratch_pages_prop.sv --top erm_scratch_pages_prop
busy_map: read_slang erm_pkg_small.sv erm_fifo.sv erm_rr_arb.sv erm_ram_1p.sv erm_scratch_freelist.sv erm_scratch_xlate.sv erm_scratch_pages_prop.sv --top erm_scratch_pages_prop
cover: read_slang erm_pkg_small.sv erm_fifo.sv erm_rr_arb.sv erm_ram_1p.sv erm_scratch_freelist.sv erm_scratch_xlate.sv erm_scratch_pages_prop.sv --top erm_scratch_pages_prop
any_pages: read_slang -D ANY_PAGES -D NO_TRANSLATIONS erm_pkg_small.sv erm_fifo.sv erm_rr_arb.sv erm_ram_1p.sv erm_scratch_freelist.sv erm_scratch_xlate.sv erm_scratch_pages_prop.sv --top erm_scratch_pages_prop
prep -top erm_scratch_pages_prop

[files]
shrink_pkg.py
../../../rtl/pkg/erm_pkg.sv
../../../rtl/common/erm_fifo.sv
../../../rtl/common/erm_rr_arb.sv
../../../rtl/common/erm_ram_1p.sv
../../../rtl/scratch/erm_scratch_freelist.sv
../../../rtl/scratch/erm_scratch_xlate.sv
erm_scratch_pages_prop.sv
