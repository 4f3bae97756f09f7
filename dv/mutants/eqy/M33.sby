[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 32
multiclock on

[engines]
smtbmc yices

[script]
# Cut the scheduler with each engine down to its event path, under a module name of its own
read_verilog -lib pgt_ram_1r1w.v
read_verilog -Irtl/include pgt_gate_engine.v pgt_gate_sched.v pgt_gate_align.v pgt_gate_list.v pgt_gate_list_ram.v pgt_gate_modulo.v pgt_gate_reader.v pgt_gate_time_add.v pgt_gate_time_diff.v pgt_rr_arbiter.v pgt_commit_arb.v
script pgt_gate_event_cut.ys
rename pgt_gate_sched pgt_gate_sched_gold
write_verilog -noattr pgt_gate_sched_gold.v
design -reset
read_verilog -lib pgt_ram_1r1w.v
read_verilog -Irtl/include gate/pgt_gate_engine.v pgt_gate_sched.v pgt_gate_align.v pgt_gate_list.v pgt_gate_list_ram.v pgt_gate_modulo.v pgt_gate_reader.v pgt_gate_time_add.v pgt_gate_time_diff.v pgt_rr_arbiter.v pgt_commit_arb.v
script pgt_gate_event_cut.ys
rename pgt_gate_sched pgt_gate_sched_gate
write_verilog -noattr pgt_gate_sched_gate.v
design -reset
read_slang -DFORMAL -Irtl/include pgt_gate_sched_gold.v pgt_gate_sched_gate.v pgt_gate_wake.v pgt_power_ctrl.v pgt_tick.v pgt_clock_gate.v pgt_gate_list_ram.v pgt_ram_1r1w.v pgt_gate_wake_lockstep.sv --top pgt_gate_wake_lockstep
prep -top pgt_gate_wake_lockstep

[files]
rtl/include rtl/include
gate/pgt_gate_engine.v build/eqy/M33/gate/rtl/gate/pgt_gate_engine.v
rtl/gate/pgt_gate_engine.v
rtl/gate/pgt_gate_sched.v
rtl/gate/pgt_gate_align.v
rtl/gate/pgt_gate_list.v
rtl/gate/pgt_gate_list_ram.v
rtl/gate/pgt_gate_modulo.v
rtl/gate/pgt_gate_reader.v
rtl/gate/pgt_gate_time_add.v
rtl/gate/pgt_gate_time_diff.v
rtl/gate/pgt_gate_wake.v
rtl/common/pgt_rr_arbiter.v
rtl/common/pgt_commit_arb.v
rtl/common/pgt_tick.v
rtl/lib/pgt_ram_1r1w.v
rtl/lib/pgt_clock_gate.v
rtl/power/pgt_power_ctrl.v
dv/mutants/eqy/pgt_gate_event_cut.ys
dv/mutants/eqy/pgt_gate_wake_lockstep.sv
