[tasks]
ge
xg
reach

[options]
ge: mode prove
xg: mode prove
ge: depth 4
xg: depth 4
reach: mode cover
reach: depth 40
multiclock on

[engines]
smtbmc yices

[script]
# Give the mutated copy its own module name
read_verilog -Irtl/include gate/pgt_time_follower.v
xg: chparam -set PERIOD_NS 6 -set PERIOD_FRAC_NUM 2 -set PERIOD_FRAC_DEN 5 pgt_time_follower
rename pgt_time_follower pgt_time_follower_gate
proc
write_verilog -noattr pgt_time_follower_gate.v
design -reset
ge: read_slang -DFORMAL -Irtl/include pgt_time_follower_gate.v pgt_time_follower.v pgt_reset_sync.v pgt_sync_data.v pgt_sync_bit.v pgt_time_follower_lockstep.sv --top pgt_time_follower_lockstep
reach: read_slang -DFORMAL -Irtl/include pgt_time_follower_gate.v pgt_time_follower.v pgt_reset_sync.v pgt_sync_data.v pgt_sync_bit.v pgt_time_follower_lockstep.sv --top pgt_time_follower_lockstep
xg: read_slang -DFORMAL -Irtl/include pgt_time_follower_gate.v pgt_time_follower.v pgt_reset_sync.v pgt_sync_data.v pgt_sync_bit.v pgt_time_follower_lockstep.sv --top pgt_time_follower_lockstep -G PERIOD_NS=6 -G PERIOD_FRAC_NUM=2 -G PERIOD_FRAC_DEN=5
prep -top pgt_time_follower_lockstep

[files]
rtl/include rtl/include
gate/pgt_time_follower.v build/eqy/M18/gate/rtl/common/pgt_time_follower.v
rtl/common/pgt_time_follower.v
rtl/lib/pgt_reset_sync.v
rtl/lib/pgt_sync_data.v
rtl/lib/pgt_sync_bit.v
dv/mutants/eqy/pgt_time_follower_lockstep.sv
