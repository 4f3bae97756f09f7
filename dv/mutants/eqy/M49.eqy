# The mutant widens the zero extension of beat_data in word_next. The shifted
# beat is cut to the word width, and a left shift moves no high bit down, so
# every partition of both port widths must match.

[gold]
read_verilog -Irtl/include rtl/rx/pgt_rx_port.v dv/mutants/eqy/pgt_rx_port_pair.v
prep -top pgt_rx_port_pair
flatten
opt_clean

[gate]
read_verilog -Irtl/include build/eqy/M49/gate/rtl/rx/pgt_rx_port.v dv/mutants/eqy/pgt_rx_port_pair.v
prep -top pgt_rx_port_pair
flatten
opt_clean

[strategy sat]
use sat
depth 5
