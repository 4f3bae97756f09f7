[tasks]
prove_guard prove
prove_pipeline prove
prove_express_tied prove
prove_decided prove
prove_decided_room prove
prove_preempt_tied prove
prove_bounded prove
prove_queue_tied prove
prove_one_update prove
prove_back prove
prove_class_0 prove
prove_class_1 prove
prove_class_2 prove
prove_start prove
cover

[options]
# The ties and stage claims of the harness make every assertion inductive in
# one step, so k-induction at depth 1 proves it. Each prove task checks one
# group of assertions after a cycle in which all groups held. The two offer
# checks and the guard also take some groups of their own cycle as given.
# This is sound because each group so taken is proved from the cycle before
# alone, so the order has no loop. The opening time and ptp_time are tied to
# zero, which leaves every early opening due, because the opening compare can
# only withhold an offer. With two tasks at a time on a machine loaded well
# past its cores, the fourteen prove tasks took 4,644 s in all, the longest
# (prove_guard) 2,968 s. The cover task reaches a join of the guard queue,
# which takes four preemptable starts, at step 41, in 2,028 s.
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 42

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove_start: read_slang -DFORMAL -DGUARD_GROUP=GROUP_START -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_guard: read_slang -DFORMAL -DGUARD_GROUP=GROUP_GUARD -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_express_tied: read_slang -DFORMAL -DGUARD_GROUP=GROUP_EXPRESS_TIED -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_preempt_tied: read_slang -DFORMAL -DGUARD_GROUP=GROUP_PREEMPT_TIED -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_queue_tied: read_slang -DFORMAL -DGUARD_GROUP=GROUP_QUEUE_TIED -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_bounded: read_slang -DFORMAL -DGUARD_GROUP=GROUP_BOUNDED -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_one_update: read_slang -DFORMAL -DGUARD_GROUP=GROUP_ONE_UPDATE -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_decided: read_slang -DFORMAL -DGUARD_GROUP=GROUP_DECIDED -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_decided_room: read_slang -DFORMAL -DGUARD_GROUP=GROUP_DECIDED_ROOM -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_pipeline: read_slang -DFORMAL -DGUARD_GROUP=GROUP_PIPELINE -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_back: read_slang -DFORMAL -DGUARD_GROUP=GROUP_BACK -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_class_0: read_slang -DFORMAL -DGUARD_GROUP=GROUP_CLASS_0 -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_class_1: read_slang -DFORMAL -DGUARD_GROUP=GROUP_CLASS_1 -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prove_class_2: read_slang -DFORMAL -DGUARD_GROUP=GROUP_CLASS_2 -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
cover: read_slang -DFORMAL -I. pgt_egress_guard.v pgt_egress_select.v pgt_egress_guard_formal.sv --top pgt_egress_guard_formal
prep -top pgt_egress_guard_formal
flatten
async2sync
opt -full
setundef -undriven -anyseq

[files]
rtl/egress/pgt_egress_guard.v
rtl/egress/pgt_egress_select.v
build/formal/small/pgt_defs.vh
dv/formal/pgt_egress_guard_formal.sv
