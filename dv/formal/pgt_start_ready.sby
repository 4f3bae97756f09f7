[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. pgt_egress_guard.v pgt_egress_select.v pgt_buf_read.v pgt_start_ready_formal.sv --top pgt_start_ready_formal
prep -top pgt_start_ready_formal
flatten
techmap t:$shiftx
async2sync
opt
setundef -undriven -anyseq
setundef -zero

[files]
rtl/egress/pgt_egress_guard.v
rtl/egress/pgt_egress_select.v
rtl/buffer/pgt_buf_read.v
build/formal/small/pgt_defs.vh
dv/formal/pgt_start_ready_formal.sv
