# The mutant stops writing the top bit of the switch slot, which then keeps its
# reset value of 0. The partitions match only if that bit is 0 in the design
# too, wherever the rest of the engine can reach.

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
