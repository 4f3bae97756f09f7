[tasks]
prove_guard prove
prove_pipeline prove
prove_express_tied prove
prove_decided prove
prove_preempt_tied prove
prove_bounded prove
prove_whole_tied prove
prove_one_update prove
prove_start prove
cover

[options]
# The ties and stage claims of the harness make every assertion inductive in
# one step, so k-induction at depth 1 proves it. Each prove task checks one
# group of assertions after a cycle in which all groups held. One task over
# all groups took 700 s on one core, and the nine tasks take 380 s in all, of
# which the guard group takes 210 s.
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 21

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove_start: read_slang -DFORMAL -DGUARD_GROUP=GROUP_START -I. pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_guard: read_slang -DFORMAL -DGUARD_GROUP=GROUP_GUARD -I. pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_express_tied: read_slang -DFORMAL -DGUARD_GROUP=GROUP_EXPRESS_TIED -I. pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_preempt_tied: read_slang -DFORMAL -DGUARD_GROUP=GROUP_PREEMPT_TIED -I. pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_whole_tied: read_slang -DFORMAL -DGUARD_GROUP=GROUP_WHOLE_TIED -I. pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_bounded: read_slang -DFORMAL -DGUARD_GROUP=GROUP_BOUNDED -I. pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_one_update: read_slang -DFORMAL -DGUARD_GROUP=GROUP_ONE_UPDATE -I. pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_decided: read_slang -DFORMAL -DGUARD_GROUP=GROUP_DECIDED -I. pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_pipeline: read_slang -DFORMAL -DGUARD_GROUP=GROUP_PIPELINE -I. pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
cover: read_slang -DFORMAL -I. pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prep -top pgt_egress_guard_formal
flatten
async2sync
opt -full
setundef -undriven -anyseq

[files]
rtl/egress/pgt_egress_select.v
build/formal/small/pgt_defs.vh
dv/formal/pgt_egress_guard_formal.sv
