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
read_slang -DFORMAL -I. pgt_ram_1r1w.v pgt_buf_refcount.v pgt_refcount_formal.sv --top pgt_refcount_formal
prep -top pgt_refcount_formal
setundef -anyseq

[files]
rtl/lib/pgt_ram_1r1w.v
rtl/buffer/pgt_buf_refcount.v
build/formal/small/pgt_defs.vh
dv/formal/pgt_refcount_formal.sv
