#!/usr/bin/env bash
# Mutant equivalence proofs

set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
table=$root/dv/mutants/mutants.tsv
configs=$root/dv/mutants/eqy
out=$root/build/eqy
limit=600
script_limit=3600
jobs=4

usage() {
  echo "usage: prove.sh [--jobs count] [--timeout seconds] id ..." >&2
  exit 2
}

ids=()
while [ $# -gt 0 ]; do
  case $1 in
    --jobs) jobs=${2:?}; shift ;;
    --timeout) limit=${2:?}; shift ;;
    -*) usage ;;
    *) ids+=("$1") ;;
  esac
  shift
done
[ ${#ids[@]} -gt 0 ] || usage
export TMPDIR=${TMPDIR:-/tmp}
failed=0

for id in "${ids[@]}"; do
  begin=$SECONDS
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo "prove: no row $id" >&2; failed=1; continue; }
  IFS=$'\t' read -r _ _ file line _ _ old new _ _ <<<"$row"
  gate=$out/$id/gate/$file

  # Write the mutated copy of the one file
  mkdir -p "$(dirname "$gate")"
  # Find a moved line by its text, taking the occurrence nearest the drawn line
  drawn=$line
  line=$(tr '\t' ' ' <"$root/$file" | grep -nxF -- "$old" | cut -d: -f1 | awk -v drawn="$drawn" '
    { distance = $1 > drawn ? $1 - drawn : drawn - $1
      if (best == "" || distance < best) { best = distance; found = $1; tie = 0 }
      else if (distance == best) tie = 1 }
    END { if (found != "" && !tie) print found }')
  if [ -z "$line" ]; then
    echo "prove: $id line gone"
    failed=1
    continue
  fi
  [ "$line" != "$drawn" ] && echo "prove: $id line moved from $drawn to $line"
  NEW=$new awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' "$root/$file" >"$gate"
  echo "prove: $id $file:$line applied to $gate"

  # Run the eqy partitions, then the miter
  ran=0
  if [ -f "$configs/$id.eqy" ]; then
    ran=1
    echo "prove: $id eqy"
    if (cd "$root" && timeout -k 30 "$limit" eqy -f -j "$jobs" -d "$out/$id/eqy" "$configs/$id.eqy") >"$out/$id/eqy.log" 2>&1 &&
      [ -f "$out/$id/eqy/PASS" ]; then
      echo "prove: $id eqy PASS"
    else
      echo "prove: $id eqy did not pass, see $out/$id/eqy.log"
      failed=1
    fi
  fi
  if [ -f "$configs/$id.sby" ]; then
    ran=1
    echo "prove: $id sby"
    rm -rf "$out/$id"/sby*/
    if (cd "$root" && timeout -k 30 "$limit" sby -f -j "$jobs" --prefix "$out/$id/sby" "$configs/$id.sby") >"$out/$id/sby.log" 2>&1; then
      for status in "$out/$id"/sby*/status; do
        echo "prove: $id sby $(basename "$(dirname "$status")") $(awk '{ print $1 }' "$status")"
      done
    else
      echo "prove: $id sby did not pass, see $out/$id/sby.log"
      failed=1
    fi
  fi
  if [ -f "$configs/$id.ys" ]; then
    ran=1
    echo "prove: $id yosys"
    if (cd "$root" && timeout -k 30 "$script_limit" yosys -q -l "$out/$id/yosys.log" "$configs/$id.ys") \
      >/dev/null 2>&1; then
      echo "prove: $id yosys PASS"
    else
      echo "prove: $id yosys did not pass, see $out/$id/yosys.log"
      failed=1
    fi
  fi
  [ "$ran" -eq 1 ] || { echo "prove: $id has no eqy, sby or ys config"; failed=1; }
  echo "prove: $id ended after $((SECONDS - begin)) s"
done

exit "$failed"
