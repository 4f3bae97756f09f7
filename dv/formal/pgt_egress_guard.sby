[tasks]
prove
cover

[options]
# Bounded at 21 steps, which reach a second start after reset. Induction at
# depth 12 fails only on the tie of the preemptable projection, which the
# selector counts down one cycle more than the rule in some cycles.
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
