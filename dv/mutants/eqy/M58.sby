[tasks]
reader
engine

[options]
reader: mode prove
reader: depth 2
engine: mode prove
engine: depth 1

[engines]
smtbmc yices

[script]
# Case tables stay logic, because the induction would take the contents of a ROM as free state
# Write the mutated copy under its own module name, and the product the same way, so that
# the logic that both share is merged
reader: read_verilog -Irtl/include gate/pgt_gate_reader.v
reader: rename pgt_gate_reader pgt_gate_reader_gate
reader: proc -norom
reader: write_verilog -noattr pgt_gate_reader_gate.v
reader: design -reset
reader: read_verilog -Irtl/include pgt_gate_reader.v
reader: proc -norom
reader: write_verilog -noattr pgt_gate_reader_gold.v
reader: design -reset
reader: read_slang --no-proc -DFORMAL -Irtl/include pgt_gate_reader_gate.v pgt_gate_reader_gold.v pgt_rr_arbiter.v pgt_gate_time_add.v pgt_gate_time_diff.v pgt_gate_reader_lockstep.sv --top pgt_gate_reader_lockstep
reader: proc -norom
reader: prep -top pgt_gate_reader_lockstep
engine: read_slang --no-proc -DFORMAL -Irtl/include pgt_gate_engine.v pgt_gate_time_diff.v pgt_gate_engine_lockstep.sv --top pgt_gate_engine_lockstep
engine: proc -norom
engine: prep -top pgt_gate_engine_lockstep

[files]
rtl/include rtl/include
gate/pgt_gate_reader.v build/eqy/M58/gate/rtl/gate/pgt_gate_reader.v
rtl/gate/pgt_gate_reader.v
rtl/gate/pgt_gate_engine.v
rtl/common/pgt_rr_arbiter.v
rtl/gate/pgt_gate_time_add.v
rtl/gate/pgt_gate_time_diff.v
dv/mutants/eqy/pgt_gate_reader_lockstep.sv
dv/mutants/eqy/pgt_gate_engine_lockstep.sv
