[tasks]
ge
xg
reach

[options]
ge: mode prove
xg: mode prove
ge: depth 3
xg: depth 3
reach: mode cover
reach: depth 12

[engines]
smtbmc yices

[script]
# Give the mutated copy its own module name
read_verilog -Irtl/include gate/pgt_tx_bridge.v
xg: chparam -set DATA_WIDTH 64 pgt_tx_bridge
rename pgt_tx_bridge pgt_tx_bridge_gate
proc
write_verilog -noattr pgt_tx_bridge_gate.v
design -reset
ge: read_slang -DFORMAL -Irtl/include pgt_tx_bridge_gate.v pgt_tx_bridge.v pgt_tx_core.v pgt_tx_bridge_parts.v pgt_tx_bridge_lockstep.sv --top pgt_tx_bridge_lockstep
reach: read_slang -DFORMAL -Irtl/include pgt_tx_bridge_gate.v pgt_tx_bridge.v pgt_tx_core.v pgt_tx_bridge_parts.v pgt_tx_bridge_lockstep.sv --top pgt_tx_bridge_lockstep
xg: read_slang -DFORMAL -Irtl/include pgt_tx_bridge_gate.v pgt_tx_bridge.v pgt_tx_core.v pgt_tx_bridge_parts.v pgt_tx_bridge_lockstep.sv --top pgt_tx_bridge_lockstep -G DATA_WIDTH=64
prep -top pgt_tx_bridge_lockstep
# Make the outputs of the empty parts free in each copy
setundef -undriven -anyseq

[files]
rtl/include rtl/include
gate/pgt_tx_bridge.v build/eqy/M50/gate/rtl/tx/pgt_tx_bridge.v
rtl/tx/pgt_tx_bridge.v
rtl/tx/pgt_tx_core.v
dv/mutants/eqy/pgt_tx_bridge_parts.v
dv/mutants/eqy/pgt_tx_bridge_lockstep.sv
