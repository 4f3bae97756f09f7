# Phosgenite-TSN timing constraints

# Keep the core clock first, because the flow takes the synthesis target from
# the first period in this file. Units are picoseconds.
create_clock -name clk -period 1667 [get_ports clk]
set core_period [get_property [get_clocks clk] period]

# Port clocks of the block
foreach {bus count period} {xg_rx_clk 2 6400 xg_tx_clk 2 6400 ge_rx_clk 6 8000 ge_tx_clk 6 8000} {
  for {set port 0} {$port < $count} {incr port} {
    if {[llength [get_ports -quiet "$bus\[$port\]"]]} {
      create_clock -name $bus$port -period $period [get_ports "$bus\[$port\]"]
    }
  }
}

# Port clocks of a bridge laid out alone, 10G with a 64-bit client bus
foreach {clock data} {rx_clk rx_data tx_clk tx_e_data} {
  if {[llength [get_ports -quiet $clock]]} {
    set period [expr {[llength [get_ports $data*]] == 64 ? 6400 : 8000}]
    create_clock -name $clock -period $period [get_ports $clock]
  }
}

# Give the gated slice clock of a unit laid out alone the core period. It is
# the core clock behind a clock gate, so it shares the core clock's group.
set core_clocks [get_clocks clk]
set slice_ports [get_ports -quiet slice_clk]
if {[llength $slice_ports] == 1 && [get_property [lindex $slice_ports 0] direction] eq "input"} {
  create_clock -name slice_clk -period $core_period [get_ports slice_clk]
  lappend core_clocks [get_clocks slice_clk]
}

# Port delays from the port timing table of the interface specification. The
# maximum is 30% of the port clock's period. The minimum input delay of 50 ps is
# one register of the driving block in the fast corner, and the minimum output
# delay of -50 ps keeps every output for 50 ps after the edge, for the hold
# time of the receiving register. Place and route repairs hold to both.
set input_delay [dict create]
set constrained [dict create]
proc set_port_delays {clock ports} {
  global input_delay constrained
  set maximum [expr {round(0.3 * [get_property [get_clocks $clock] period])}]
  foreach port $ports {
    set name [get_full_name $port]
    dict set constrained $name $clock
    if {[get_property $port direction] eq "input"} {
      dict set input_delay $name $maximum
      set_input_delay -clock $clock -max $maximum $port
      set_input_delay -clock $clock -min 50 $port
    } else {
      set_output_delay -clock $clock -max $maximum $port
      set_output_delay -clock $clock -min -50 $port
    }
  }
}

# Select the bits of one port in a flat per-port bus
proc port_slice {bus port width} {
  set names {}
  for {set bit [expr {$port * $width}]} {$bit < ($port + 1) * $width} {incr bit} {
    lappend names "$bus\[$bit\]"
  }
  return [get_ports -quiet $names]
}

# 10G client ports of the block
for {set port 0} {$port < 2} {incr port} {
  if {[llength [get_clocks -quiet xg_rx_clk$port]]} {
    set ports {}
    foreach {bus width} {xg_rx_rst_n 1 xg_rx_valid 1 xg_rx_data 64 xg_rx_keep 8 xg_rx_last 1
      xg_rx_error 1} {
      lappend ports {*}[port_slice $bus $port $width]
    }
    set_port_delays xg_rx_clk$port $ports
  }

  if {[llength [get_clocks -quiet xg_tx_clk$port]]} {
    set ports {}
    foreach {bus width} {xg_tx_rst_n 1 xg_tx_e_valid 1 xg_tx_e_data 64 xg_tx_e_keep 8
      xg_tx_e_last 1 xg_tx_e_error 1 xg_tx_e_ready 1 xg_tx_p_valid 1 xg_tx_p_data 64
      xg_tx_p_keep 8 xg_tx_p_last 1 xg_tx_p_error 1 xg_tx_p_ready 1 xg_tx_hold 1
      xg_tx_lpi_req 1 xg_tx_preempt_active 1} {
      lappend ports {*}[port_slice $bus $port $width]
    }
    set_port_delays xg_tx_clk$port $ports
  }
}

# 1G client ports of the block
for {set port 0} {$port < 6} {incr port} {
  if {[llength [get_clocks -quiet ge_rx_clk$port]]} {
    set ports {}
    foreach {bus width} {ge_rx_rst_n 1 ge_rx_valid 1 ge_rx_data 8 ge_rx_last 1 ge_rx_error 1} {
      lappend ports {*}[port_slice $bus $port $width]
    }
    set_port_delays ge_rx_clk$port $ports
  }

  if {[llength [get_clocks -quiet ge_tx_clk$port]]} {
    set ports {}
    foreach {bus width} {ge_tx_rst_n 1 ge_tx_e_valid 1 ge_tx_e_data 8 ge_tx_e_last 1
      ge_tx_e_error 1 ge_tx_e_ready 1 ge_tx_p_valid 1 ge_tx_p_data 8 ge_tx_p_last 1
      ge_tx_p_error 1 ge_tx_p_ready 1 ge_tx_hold 1 ge_tx_lpi_req 1 ge_tx_preempt_active 1} {
      lappend ports {*}[port_slice $bus $port $width]
    }
    set_port_delays ge_tx_clk$port $ports
  }
}

# Client ports of a bridge laid out alone. The reset status, word and pending
# flags belong to the core side.
foreach {clock pattern} {rx_clk rx_* tx_clk tx_*} {
  if {[llength [get_clocks -quiet $clock]]} {
    set ports {}
    foreach port [get_ports $pattern] {
      set name [get_full_name $port]
      if {$name ni {rx_clk tx_clk rx_reset_active rx_word_valid tx_pending}} {
        lappend ports $port
      }
    }
    set_port_delays $clock $ports
  }
}

# Time every other port against the core clock. The gated clocks that power
# control drives out are clocks and are timed at their loads in the block.
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set ports {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {![dict exists $constrained $name] && $name ni $clock_ports} {
    lappend ports $port
  }
}
foreach port [all_outputs] {
  if {![dict exists $constrained [get_full_name $port]] &&
      ![regexp {^slice_clk\[} [get_full_name $port]]} {
    lappend ports $port
  }
}
set_port_delays clk $ports

# Drive every data input from a BUFx2 cell and load every output with 3.9 fF,
# the assumptions of the port timing table. Clocks and resets stay ideal,
# because they reach thousands of pins and are buffered only in placement.
set data_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ni $clock_ports && ![string match *rst_n* $name]} {
    lappend data_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# Declare every clock asynchronous to every other. OpenSTA drops all
# exceptions on paths between asynchronous groups, so -allow_paths keeps those
# paths timed and the crossing bounds below take effect. A crossing that is
# not through a synchronizer then shows up as a failing path.
set groups [list -group $core_clocks]
foreach clock [all_clocks] {
  if {[get_name $clock] ni {clk slice_clk}} {
    lappend groups -group $clock
  }
}
set_clock_groups -name unrelated -asynchronous -allow_paths {*}$groups

# Find the clock of a register
proc register_clock {cell} {
  set pin [get_pins -of_objects $cell -filter "is_register_clock == 1"]
  return [get_name [lindex [get_property $pin clocks] 0]]
}

proc other_clocks {name} {
  set clocks {}
  foreach clock [all_clocks] {
    if {[get_name $clock] ne $name} {
      lappend clocks $clock
    }
  }
  return $clocks
}

proc period {name} {
  return [get_property [get_clocks $name] period]
}

# Give the clocks that a register of a domain may be clocked by. A unit laid
# out alone reads a crossing with flops on its slice clock as well as on clk.
proc domain_clocks {name} {
  global core_clocks
  if {$name in {clk slice_clk}} {
    return $core_clocks
  }
  return [get_clocks $name]
}

# Name the instance that holds a register. A kept module adds a '/' to the
# path and a flattened one a '.', so either may come before the register.
proc owner {cell register} {
  return [regsub "\[./\]$register.*\$" [get_full_name $cell] {}]
}

# Find the clock of a named synchronizer inside an instance
proc child_clock {instance child} {
  global sync_clock
  foreach separator {. /} {
    if {[dict exists $sync_clock $instance$separator$child]} {
      return [dict get $sync_clock $instance$separator$child]
    }
  }
  error "no synchronizer $child in $instance"
}

# Group synchronizer flops by instance and by clock
set sync_clock [dict create]
set sync_cells [dict create]
foreach cell [get_cells -quiet {*sync_chain*}] {
  set instance [owner $cell sync_chain]
  if {![dict exists $sync_clock $instance]} {
    dict set sync_clock $instance [register_clock $cell]
  }
  dict lappend sync_cells [dict get $sync_clock $instance] $cell
}

# Bound every path into a synchronizer (gray pointers, toggles and levels) to
# one core period, the shortest period in the block. Clock latency is left out
# and hold is not checked, because the two clocks have no phase relation.
dict for {clock cells} $sync_cells {
  set_max_delay 1667 -ignore_clock_latency -from [other_clocks $clock] -to $cells
  set_false_path -hold -from [other_clocks $clock] -to $cells
}

# Add the external delay to the bound of a port that drives a synchronizer
# directly, because its arrival already includes that delay.
dict for {clock cells} $sync_cells {
  set inputs [get_pins -of_objects $cells -filter "lib_pin_name == D"]
  foreach pin [get_fanin -to $inputs -startpoints_only -flat] {
    if {[get_property $pin is_port]} {
      set port [get_ports [get_full_name $pin]]
      set bound [expr {1667 + [dict get $input_delay [get_full_name $port]]}]
      set_max_delay $bound -ignore_clock_latency -from $port -to $cells
    }
  }
}

# Bound the FIFO array reads to one read-side period. A word is written at least
# two read cycles before its write pointer is seen on the read side.
set fifo_cells [dict create]
foreach cell [get_cells -quiet {*g_flops?storage*}] {
  dict lappend fifo_cells [owner $cell g_flops] $cell
}
dict for {fifo cells} $fifo_cells {
  set clock [child_clock $fifo u_wr_pointer_sync]
  set_max_delay [period $clock] -ignore_clock_latency -from $cells -to [domain_clocks $clock]
  set_false_path -hold -from $cells -to [domain_clocks $clock]
}

# Bound the held word of each handshake synchronizer to one destination period.
# It is stable for two destination cycles before it is sampled.
set hold_cells [dict create]
foreach cell [get_cells -quiet {*src_hold_q*}] {
  dict lappend hold_cells [owner $cell src_hold_q] $cell
}
dict for {sync cells} $hold_cells {
  set clock [child_clock $sync u_request_sync]
  set_max_delay [period $clock] -ignore_clock_latency -from $cells -to [domain_clocks $clock]
  set_false_path -hold -from $cells -to [domain_clocks $clock]
}

# Cut the reset inputs of the reset synchronizers, which take a reset of any
# domain asynchronously. The first stage keeps its name after synthesis, and
# the last stage is the register that the chain feeds.
set reset_cells {}
foreach cell [get_cells -quiet {*release_chain*}] {
  lappend reset_cells $cell
  set chain_output [get_pins -of_objects $cell -filter "direction == output"]
  foreach pin [get_fanout -from $chain_output -endpoints_only -flat] {
    lappend reset_cells [get_cells -of_objects $pin]
  }
}
if {[llength $reset_cells]} {
  set_false_path -to [get_pins -of_objects $reset_cells -filter "lib_pin_name == RESETN"]
}
