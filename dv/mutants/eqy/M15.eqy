# The mutant only widens the zero extension of one factor. The product is cut to
# the width of beat_position, and the low bits of a product do not depend on
# the high bits of its factors, so every partition must match.

[gold]
read_verilog -Irtl/include rtl/rx/pgt_rx_port.v
prep -top pgt_rx_port

[gate]
read_verilog -Irtl/include build/eqy/M15/gate/rtl/rx/pgt_rx_port.v
prep -top pgt_rx_port

[strategy sat]
use sat
depth 5
