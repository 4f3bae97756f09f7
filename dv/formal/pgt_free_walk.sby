[tasks]
prove
cover

[options]
# Chains are built from four cells, so frames hold 1 to 4 cells. With 16
# cells the induction step had not ended after ten minutes.
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -G USED_WIDTH=2 -DFORMAL -I. pgt_buf_free.v pgt_free_walk_formal.sv --top pgt_free_walk_formal
prep -top pgt_free_walk_formal
flatten
techmap t:$shiftx
async2sync
opt
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/buffer/pgt_buf_free.v
rtl/include/pgt_defs.vh
dv/formal/pgt_free_walk_formal.sv
