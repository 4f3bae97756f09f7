# Hold repair buffer limit

# Raise the hold repair limit from the tool's 20% of instances. A unit laid
# out alone registers its wide input buses straight from the ports, and each
# of those bits needs about three buffers to meet the 50 ps minimum input delay
# behind the clock tree's insertion delay.
if {[info procs pgt_repair_timing_helper] eq ""} {
  rename repair_timing_helper pgt_repair_timing_helper
  proc repair_timing_helper {args} {
    pgt_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
