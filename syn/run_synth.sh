#!/usr/bin/env bash
# Synthesis and post-synthesis timing

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${SYNTH_UNIT:-pgt_switch}
build=$root/build/syn
[ "$top" = pgt_switch ] || build=$root/build/syn_$top
sources=$build/src
work=$build/work
reports=$build/reports
flow=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}
jobs=${JOBS:-4}
results=$work/results/asap7/$top/base

# Keep temporary paths short, because abc can hang on a long TMPDIR
export TMPDIR=/tmp

flow_make() {
  make -C "$flow" DESIGN_CONFIG="$sources/syn/config.mk" WORK_HOME="$work" NUM_CORES="$jobs" \
    PGT_UNIT="$top" "$@"
}

# List the memories that the flow refuses, with their hierarchical names
list_refused_memories() {
  python3 - "$results/mem.json" <<'EOF'
import json
import sys

design = json.load(open(sys.argv[1]))
for module in design["modules"].values():
    for cell in module["cells"].values():
        if not cell["type"].startswith("$mem"):
            continue
        width = int(cell["parameters"]["WIDTH"], 2)
        depth = int(cell["parameters"]["SIZE"], 2)
        if width * depth > 4096:
            name = cell["parameters"]["MEMID"].lstrip("\\")
            print(f"synth:   {name}  {width} x {depth} ({width * depth} bits)")
EOF
}

if [ "${1:-}" = --timing ]; then
  # Re-time the last netlist with the current constraints
  [ -f "$results/1_synth.odb" ] || {
    echo "synth: FAILED, no netlist in $work to re-time"
    exit 1
  }
  echo "synth: re-timing the netlist in $work with syn/constraint.sdc"
  cp "$root/syn/constraint.sdc" "$sources/syn/"
  cp "$root/syn/constraint.sdc" "$results/1_synth.sdc"
  rm -rf "$reports"
  mkdir -p "$reports"
else
  # Copy the design so that the flow reads a fixed snapshot
  echo "synth: copying rtl/ and syn/ to $sources"
  rm -rf "$sources" "$work" "$reports"
  mkdir -p "$sources/syn" "$reports"
  cp -r "$root/rtl" "$sources/"
  cp "$root/syn/config.mk" "$root/syn/constraint.sdc" "$root/syn/hold_repair.tcl" "$sources/syn/"

  # Synthesize
  echo "synth: running the flow's synthesis step, log in $build/synth.log"
  if ! flow_make synth 2>&1 | tee "$build/synth.log" |
    grep --line-buffered -E '^[0-9]+\. Executing|^Elapsed time' | grep --line-buffered -v Liberty |
    sed -u 's/^/synth:   /'; then
    if [ -f "$results/mem.json" ] && grep -q SYNTH_MEMORY_MAX_BITS "$build/synth.log"; then
      echo "synth: memories refused by the flow (over 4096 bits and not mapped to a macro):"
      list_refused_memories
    fi
    echo "synth: FAILED in the synthesis step"
    exit 1
  fi
fi

# List cells, flops and RAM macros per unit
if ! "$root/syn/unit_report.py" "$work/reports/asap7/$top/base/synth_stat.txt" "$top" \
  >"$reports/units.rpt"; then
  sed 's/^/synth: /' "$reports/units.rpt"
  echo "synth: FAILED, the unit report is incomplete"
  exit 1
fi
sed 's/^/synth: /' "$reports/units.rpt"
cells=$(awk '$2 == "total" { print $3 }' "$reports/units.rpt")
[ -n "$cells" ] || {
  echo "synth: FAILED, no cell total in $reports/units.rpt"
  exit 1
}
echo "synth: $cells cells"

# Write the timing script
cat >"$build/timing.tcl" <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Time data pins only, because resets are not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Count the cells on a path, and find its slowest single stage
proc path_shape {path} {
  set depth 0
  set stage 0.0
  set previous {}
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr depth
      if {$previous ne {} && $arrival - $previous > $stage} {
        set stage [expr {$arrival - $previous}]
      }
    }
    set previous $arrival
  }
  if {![get_property [get_property $path startpoint] is_port]} {
    incr depth -1
  }
  return [list $depth $stage]
}

proc worst_slack {group scene delay} {
  set paths [find_timing_paths -path_group [list $group] -scenes $scene -path_delay $delay \
    -sort_by_slack -group_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

proc clock_name {clock} {
  if {$clock eq "NULL" || $clock eq ""} {
    return port
  }
  return [get_name $clock]
}

# Name a register without its bit index, cell suffix and pin
proc register_name {pin} {
  set name [regsub {/[^/]*$} [get_full_name $pin] {}]
  set name [regsub {\$_.*$} $name {}]
  return [regsub -all {\[[0-9]+\]} $name {[*]}]
}

set groups {}
foreach clock [all_clocks] {
  lappend groups [get_name $clock]
}
lappend groups {path delay}

set report [open $::env(PGT_TIMING_REPORT) w]
foreach scene {WC BC} {
  puts "timing: $scene corner"
  foreach group $groups {
    set setup [worst_slack $group $scene max]
    set hold [worst_slack $group $scene min]
    puts $report "worst $scene [string map {{ } _} $group] setup $setup hold $hold"
  }

  # List the ten worst register pairs of each group
  foreach group $groups {
    puts $report "\nsection $scene [string map {{ } _} $group] worst setup paths"
    puts $report [format "%10s %6s %8s  %s" slack depth "stage" "start -> end"]
    set seen {}
    foreach path [find_timing_paths -path_group [list $group] -scenes $scene -path_delay max \
        -sort_by_slack -group_path_count 2000] {
      set start [register_name [get_property $path startpoint]]
      set end [register_name [get_property $path endpoint]]
      if {[dict exists $seen "$start $end"] || [dict size $seen] == 10} {
        continue
      }
      dict set seen "$start $end" 1
      lassign [path_shape $path] depth stage
      set start_clock [clock_name [get_property $path startpoint_clock]]
      set end_clock [clock_name [get_property $path endpoint_clock]]
      puts $report [format "%10.1f %6d %8.1f  %s (%s) -> %s (%s)" [get_property $path slack] \
        $depth $stage $start $start_clock $end $end_clock]
    }
  }
  puts $report ""
}
close $report

# Keep the standard reports beside the summary
foreach scene {WC BC} {
  report_checks -scenes $scene -path_delay max -group_path_count 3 -format full \
    > $::env(PGT_REPORT_DIR)/checks_max_$scene.rpt
  report_checks -scenes $scene -path_delay min -group_path_count 3 -format full \
    > $::env(PGT_REPORT_DIR)/checks_min_$scene.rpt
}
EOF

# Time the netlist at both corners
echo "synth: timing the netlist at WC and BC, log in $build/timing.log"
export PGT_TIMING_REPORT=$reports/timing.rpt
export PGT_REPORT_DIR=$reports
flow_make run RUN_SCRIPT="$build/timing.tcl" >"$build/timing.log" 2>&1 || {
  echo "synth: FAILED in the timing step"
  exit 1
}

# Check that every corner and clock has its section
# A unit alone has the core clock only, and no crossing with a path delay
clocks=clk
if [ "$top" = pgt_switch ]; then
  clocks="clk path_delay xg_rx_clk0 xg_rx_clk1 xg_tx_clk0 xg_tx_clk1"
  for port in 0 1 2 3 4 5; do
    clocks="$clocks ge_rx_clk$port ge_tx_clk$port"
  done
fi
missing=0
for scene in WC BC; do
  for group in $clocks; do
    if ! grep -q "^section $scene $group " "$reports/timing.rpt" ||
      ! grep -qE "^worst $scene $group setup -?[0-9]" "$reports/timing.rpt"; then
      echo "synth: missing $scene report for $group"
      missing=1
    fi
  done
done
[ "$missing" -eq 0 ] || {
  echo "synth: FAILED, report incomplete"
  exit 1
}

# Print the summary
grep '^worst' "$reports/timing.rpt" | sed 's/^/synth:   /'
echo "synth: reports in $reports"
summary=$(awk '$1 == "worst" && $2 == "WC" { printf " %s %s", $3, $5 }' "$reports/timing.rpt")
echo "synth: summary cells $cells, WC worst setup slack (ps):$summary"
