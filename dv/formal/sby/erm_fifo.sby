[tasks]
depth4
depth3
cover4
cover3

[options]
depth4: mode prove
depth3: mode prove
cover4: mode cover
cover4: depth 12
cover3: mode cover
cover3: depth 12

[engines]
depth4: abc pdr
depth3: abc pdr
cover4: smtbmc yices
cover3: smtbmc yices

[script]
depth4: read_slang -G DEPTH=4 erm_fifo.sv erm_fifo_prop.sv --top erm_fifo_prop
cover4: read_slang -G DEPTH=4 erm_fifo.sv erm_fifo_prop.sv --top erm_fifo_prop
cover3: read_slang -G DEPTH=3 erm_fifo.sv erm_fifo_prop.sv --top erm_fifo_prop
depth3: read_slang -G DEPTH=3 erm_fifo.sv erm_fifo_prop.sv --top erm_fifo_prop
prep -top erm_fifo_prop

[files]
../../../rtl/common/erm_fifo.sv
erm_fifo_prop.sv
