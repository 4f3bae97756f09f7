# The mutant stops writing the top bit of the switch slot, which then holds 0
# from reset. ahead_of never returns a time with that bit set, so every
# partition must match.

[gold]
read_verilog -Irtl/include rtl/gate/pgt_gate_engine.v rtl/gate/pgt_gate_time_diff.v
prep -top pgt_gate_engine
memory_map

[gate]
read_verilog -Irtl/include build/eqy/M36/gate/rtl/gate/pgt_gate_engine.v rtl/gate/pgt_gate_time_diff.v
prep -top pgt_gate_engine
memory_map

[strategy sat]
use sat
depth 5
