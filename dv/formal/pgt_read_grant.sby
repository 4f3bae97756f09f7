[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. pgt_buf_read.v pgt_read_grant_formal.sv --top pgt_read_grant_formal
prep -top pgt_read_grant_formal
flatten
techmap t:$shiftx
async2sync
opt
setundef -undriven -anyseq
setundef -zero

[files]
rtl/buffer/pgt_buf_read.v
build/formal/small/pgt_defs.vh
dv/formal/pgt_read_grant_formal.sv
