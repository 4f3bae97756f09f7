[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 20

[engines]
smtbmc yices

[script]
# Give the mutated copy its own module name
read_verilog -Irtl/include gate/pgt_tx_core.v
rename pgt_tx_core pgt_tx_core_gate
proc
write_verilog -noattr pgt_tx_core_gate.v
design -reset
read_slang -DFORMAL -Irtl/include pgt_tx_core_gate.v pgt_tx_core.v pgt_sync_bit.v pgt_tx_core_lockstep.sv --top pgt_tx_core_lockstep
prep -top pgt_tx_core_lockstep

[files]
rtl/include rtl/include
gate/pgt_tx_core.v build/eqy/M51/gate/rtl/tx/pgt_tx_core.v
rtl/tx/pgt_tx_core.v
rtl/lib/pgt_sync_bit.v
dv/mutants/eqy/pgt_tx_core_lockstep.sv
