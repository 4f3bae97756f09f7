[tasks]
prove
cover

[options]
# The ties and stage claims of the harness make every assertion inductive in
# one step, so k-induction at depth 1 proves it. The solver takes about 24
# minutes on a loaded machine.
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 21

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prep -top pgt_egress_guard_formal
flatten
async2sync
opt -full
setundef -undriven -anyseq

[files]
rtl/egress/pgt_egress_select.v
build/formal/small/pgt_defs.vh
dv/formal/pgt_egress_guard_formal.sv
