[tasks]
ge
xg
reach

[options]
ge: mode bmc
xg: mode bmc
reach: mode cover
depth 30
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_verilog -Irtl/include gate/pgt_time_follower.v
rename pgt_time_follower pgt_time_follower_gate
read_verilog -Irtl/include pgt_time_follower.v pgt_reset_sync.v pgt_sync_data.v pgt_sync_bit.v
read_verilog -formal pgt_time_follower_miter.sv
xg: chparam -set PERIOD_NS 6 -set PERIOD_FRAC_NUM 2 -set PERIOD_FRAC_DEN 5 pgt_time_follower_miter
hierarchy -top pgt_time_follower_miter
proc
# Start both copies from one state, because the time registers carry no reset
setundef -zero -init
prep -top pgt_time_follower_miter

[files]
rtl/include rtl/include
gate/pgt_time_follower.v build/eqy/M18/gate/rtl/common/pgt_time_follower.v
rtl/common/pgt_time_follower.v
rtl/lib/pgt_reset_sync.v
rtl/lib/pgt_sync_data.v
rtl/lib/pgt_sync_bit.v
rtl/lib/pgt_sync_pulse.v
dv/mutants/eqy/pgt_time_follower_miter.sv
