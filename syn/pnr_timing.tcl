# Routed layout summary

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time the routed nets with propagated clocks and extracted parasitics
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
set sta_recovery_removal_checks_enabled 1

set report [open $::env(PGT_LAYOUT_REPORT) w]
puts $report "design $::env(DESIGN_NAME)"

# Count the logic cells and macros, leaving out fill, taps and other
# physical-only cells
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] eq "CORE"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $report "cells $cells macros $macros"

# Give the areas in square microns
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]
puts $report [format "area cells %.1f macros %.1f core %.1f" \
  [expr {$cell_area / $micron / $micron}] [expr {$macro_area / $micron / $micron}] \
  [expr {$core_area / $micron / $micron}]]

# Count the signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

proc worst_slack {group scene delay} {
  set paths [find_timing_paths -path_group [list $group] -scenes $scene -path_delay $delay \
    -sort_by_slack -group_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

# List the worst setup and hold slack of every path group at both corners
set groups {}
foreach clock [all_clocks] {
  lappend groups [get_name $clock]
}
lappend groups {path delay} asynchronous
foreach scene $::env(CORNERS) {
  puts "layout: timing the $scene corner"
  set worst_setup none
  set worst_hold none
  foreach group $groups {
    set setup [worst_slack $group $scene max]
    set hold [worst_slack $group $scene min]
    puts $report "slack $scene [string map {{ } _} $group] setup $setup hold $hold"
    if {$setup ne "none" && ($worst_setup eq "none" || $setup < $worst_setup)} {
      set worst_setup $setup
    }
    if {$hold ne "none" && ($worst_hold eq "none" || $hold < $worst_hold)} {
      set worst_hold $hold
    }
  }
  puts $report "worst $scene setup $worst_setup hold $worst_hold"
}
close $report

# Keep the worst paths beside the summary
foreach scene $::env(CORNERS) {
  report_checks -scenes $scene -path_delay max -group_path_count 3 -format full \
    > $::env(PGT_REPORT_DIR)/layout_max_$scene.rpt
  report_checks -scenes $scene -path_delay min -group_path_count 3 -format full \
    > $::env(PGT_REPORT_DIR)/layout_min_$scene.rpt
}
