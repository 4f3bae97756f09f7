[tasks]
prove
cover

[options]
# Bounded at 21 steps, which reach a second start after reset. The harness
# carries the ties and stage claims for an induction, but k-induction with
# them did not end within 30 minutes even at depth 1.
prove: mode bmc
prove: depth 21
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
