[tasks]
n4
n5
n4_taken
n5_taken
cover4
cover5

[options]
n4: mode prove
n5: mode prove
n4_taken: mode prove
n5_taken: mode prove
cover4: mode cover
cover4: depth 16
cover5: mode cover
cover5: depth 16

[engines]
n4: abc pdr
n5: abc pdr
n4_taken: abc pdr
n5_taken: abc pdr
cover4: smtbmc yices
cover5: smtbmc yices

[script]
n4: read_slang -G N=4 erm_rr_arb.sv erm_rr_arb_prop.sv --top erm_rr_arb_prop
n5: read_slang -G N=5 erm_rr_arb.sv erm_rr_arb_prop.sv --top erm_rr_arb_prop
n4_taken: read_slang -D ACCEPT_ALWAYS -G N=4 erm_rr_arb.sv erm_rr_arb_prop.sv --top erm_rr_arb_prop
n5_taken: read_slang -D ACCEPT_ALWAYS -G N=5 erm_rr_arb.sv erm_rr_arb_prop.sv --top erm_rr_arb_prop
cover4: read_slang -G N=4 erm_rr_arb.sv erm_rr_arb_prop.sv --top erm_rr_arb_prop
cover5: read_slang -G N=5 erm_rr_arb.sv erm_rr_arb_prop.sv --top erm_rr_arb_prop
prep -top erm_rr_arb_prop

[files]
../../../rtl/common/erm_rr_arb.sv
erm_rr_arb_prop.sv
