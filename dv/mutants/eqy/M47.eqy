# The mutant drops the sign bit of the current set's close time before it
# counts the time left. The entry reader hands an engine no valid set with a
# negative close (M47.sby), so both copies take their sets through
# pgt_gate_engine_ruled, which clears those signs while set_valid is high.
# opt_dff -sat then finds the close signs of the held set constant at 0, but
# not those of the current set. An entry change loads each current close as
# the next set's stored close less the current length, a relation of two
# registers that opt_dff cannot see, so the until_close partition fails.

[gold]
read_verilog -Irtl/include rtl/gate/pgt_gate_engine.v rtl/gate/pgt_gate_time_diff.v dv/mutants/eqy/pgt_gate_engine_ruled.v
prep -top pgt_gate_engine_ruled
flatten
memory_map
opt_clean
opt_dff -sat -nodffe w:u_engine.held %ci1 t:$adff %i
opt_clean

[gate]
read_verilog -Irtl/include build/eqy/M47/gate/rtl/gate/pgt_gate_engine.v rtl/gate/pgt_gate_time_diff.v dv/mutants/eqy/pgt_gate_engine_ruled.v
prep -top pgt_gate_engine_ruled
flatten
memory_map
opt_clean
opt_dff -sat -nodffe w:u_engine.held %ci1 t:$adff %i
opt_clean

[strategy sat]
use sat
depth 5
