#!/usr/bin/env bash
# Place and route by unit

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}
jobs=${JOBS:-4}

# Keep temporary paths short, because abc can hang on a long TMPDIR
export TMPDIR=/tmp

# Units: name, top module, core utilization (%), then top parameters as name
# and value pairs and flow settings as NAME=VALUE (a comma stands for a space).
# The buffer manager and the gate scheduler are past what 24 GiB can route, so
# they are laid out by their sub-modules. FRER takes a lower utilization and a
# wider macro halo, because at 40% and a 2 um halo its 14 macros left 4,523
# routing violations after three hours of detailed routing. The commit takes
# 25%, because its 1,856 port bits need a die perimeter of 178 um, and the
# register file 35% for its 4,911 port bits.
units_table="
frer           pgt_frer           25  MACRO_PLACE_HALO=5,5
lookup         pgt_lookup         40
regfile        pgt_regfile        35
power_ctrl     pgt_power_ctrl     40
egress_xg      pgt_egress_select  40  XG 1
egress_ge      pgt_egress_select  40  XG 0
rx_bridge_xg   pgt_rx_bridge      40  PORT 0 DATA_WIDTH 64
rx_bridge_ge   pgt_rx_bridge      40  PORT 2 DATA_WIDTH 8
tx_bridge_xg   pgt_tx_bridge      40  PORT 0 DATA_WIDTH 64
tx_bridge_ge   pgt_tx_bridge      40  PORT 2 DATA_WIDTH 8
buf_alloc      pgt_buf_alloc      40
buf_write_arb  pgt_buf_write_arb  40
buf_banks      pgt_buf_banks      40
buf_commit     pgt_buf_commit     25
buf_queues     pgt_buf_queues     40
buf_read       pgt_buf_read       40
buf_refcount   pgt_buf_refcount   40
buf_free       pgt_buf_free       40
gate_list      pgt_gate_list      40
gate_modulo    pgt_gate_modulo    40
gate_align     pgt_gate_align     40
gate_reader    pgt_gate_reader    40
gate_engine    pgt_gate_engine    40
"

check_only=0
if [ "${1:-}" = --check ]; then
  check_only=1
  shift
fi
selected=("$@")
if [ ${#selected[@]} -eq 0 ]; then
  mapfile -t selected < <(awk 'NF { print $1 }' <<<"$units_table")
fi

# Lay out one unit, then check it
run_unit() {
  local name=$1
  local line top utilization params
  line=$(awk -v name="$name" '$1 == name' <<<"$units_table")
  [ -n "$line" ] || {
    echo "pnr: $name FAILED: no such unit"
    return 1
  }
  read -r _ top utilization params <<<"$line"

  local build=$root/build/pnr/$name
  local work=$build/work
  local results=$work/results/asap7/$top/base
  local reports=$work/reports/asap7/$top/base
  local flow_args=(-C "$flow" DESIGN_CONFIG="$build/src/syn/config.mk" WORK_HOME="$work"
    NUM_CORES="$jobs" PGT_UNIT="$top" CORE_UTILIZATION="$utilization")
  local word top_params=() settings=()
  for word in ${params:-}; do
    if [[ $word == *=* ]]; then
      settings+=("${word//,/ }")
    else
      top_params+=("$word")
    fi
  done
  if [ ${#top_params[@]} -gt 0 ]; then
    flow_args+=(VERILOG_TOP_PARAMS="${top_params[*]}")
  fi
  flow_args+=("${settings[@]}")

  if [ "$check_only" -eq 0 ]; then
    # Copy the design so that the flow reads a fixed snapshot
    echo "pnr: $name ($top${params:+, $params}) at $utilization% utilization in $build"
    rm -rf "$build"
    mkdir -p "$build/src/syn"
    cp -r "$root/rtl" "$build/src/"
    cp "$root/syn/config.mk" "$root/syn/constraint.sdc" "$root/syn/hold_repair.tcl" "$build/src/syn/"

    # Run the flow to the end, listing its stages
    local start=$SECONDS
    make "${flow_args[@]}" finish 2>&1 | tee "$build/flow.log" |
      grep --line-buffered -E '^Running ' | sed -u "s/^/pnr:   $name: /"
    local status=${PIPESTATUS[0]}
    echo "pnr:   $name: flow ended with status $status after $(((SECONDS - start) / 60)) min"
    if [ "$status" -ne 0 ]; then
      echo "pnr: $name FAILED in the flow, log in $build/flow.log"
      return 1
    fi
  fi

  # Refuse latches and combinational loops, which the flow passes with a warning
  local synth_log=$work/logs/asap7/$top/base/1_2_yosys.log
  if [ ! -f "$synth_log" ] || [ ! -f "$reports/synth_stat.txt" ]; then
    echo "pnr: $name FAILED, no synthesis log or statistics"
    return 1
  fi
  if grep -qiE 'latch inferred|logic loop' "$synth_log" ||
    grep -qE 'DHLx|DLLx|\$_?DLATCH' "$reports/synth_stat.txt"; then
    echo "pnr: $name FAILED, latch or combinational loop in synthesis, see $synth_log"
    return 1
  fi

  # Time the routed unit at both corners. The flow's run target does not pass
  # on the tool's status, so the check relies on a fresh report.
  rm -f "$reports/layout.rpt"
  PGT_LAYOUT_REPORT=$reports/layout.rpt PGT_REPORT_DIR=$reports \
    make "${flow_args[@]}" run RUN_SCRIPT="$root/syn/pnr_timing.tcl" >"$build/layout.log" 2>&1 || {
    echo "pnr: $name FAILED in the layout timing, log in $build/layout.log"
    return 1
  }
  "$root/syn/pnr_check.py" "$name" "$reports/layout.rpt" "$reports/5_route_drc.rpt"
}

failed=()
for name in "${selected[@]}"; do
  run_unit "$name" || failed+=("$name")
done

passed=$((${#selected[@]} - ${#failed[@]}))
if [ ${#failed[@]} -eq 0 ]; then
  echo "pnr: summary: $passed of ${#selected[@]} units routed and met timing"
else
  echo "pnr: summary: $passed of ${#selected[@]} units routed and met timing, failed: ${failed[*]}"
  exit 1
fi
