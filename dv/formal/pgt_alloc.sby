[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. pgt_buf_alloc.v pgt_alloc_formal.sv --top pgt_alloc_formal
prep -top pgt_alloc_formal
flatten
techmap t:$shiftx
opt_clean
setundef -undriven -anyseq

[files]
rtl/buffer/pgt_buf_alloc.v
build/formal/small/pgt_defs.vh
dv/formal/pgt_alloc_formal.sv
