#!/usr/bin/env bash
# Mutant runner

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=$root/build/mutants
limit=3600
watchdog=200000
optimize=-O0
update=0
lint_only=0

usage() {
  echo "usage: run.sh [--update] [--lint] [--timeout seconds] [--watchdog cycles] [--opt flag] [--table file] [--units list] [id|unit ...]" >&2
  exit 2
}

selected=()
while [ $# -gt 0 ]; do
  case $1 in
    --update) update=1 ;;
    --lint) lint_only=1 ;;
    --timeout) limit=${2:?}; shift ;;
    --watchdog) watchdog=${2:?}; shift ;;
    --opt) optimize=${2:?}; shift ;;
    --table) table=${2:?}; shift ;;
    --units) read -r -a words <<<"${2:?}"; selected+=("${words[@]}"); shift ;;
    -*) usage ;;
    *) selected+=("$1") ;;
  esac
  shift
done
[ -f "$table" ] || { echo "run: no table at $table" >&2; exit 2; }
mkdir -p "$out"

# Record an outcome in the status column
record() {
  [ "$update" -eq 1 ] || return 0
  (
    flock 9
    awk -F'\t' -v OFS='\t' -v id="$1" -v status="$2" '$1 == id { $10 = status } { print }' "$table" \
      >"$out/table.$1.tmp" && cat "$out/table.$1.tmp" >"$table"
  ) 9>"$out/table.lock"
}

# Pick the rows by id or unit
rows=$(awk -F'\t' -v list="${selected[*]}" '
  BEGIN { n = split(list, words, " "); for (i = 1; i <= n; i++) wanted[words[i]] = 1 }
  /^#/ || $1 == "id" { next }
  n == 0 || ($1 in wanted) || ($2 in wanted)' "$table")
[ -n "$rows" ] || { echo "run: no rows match ${selected[*]}" >&2; exit 2; }

killed=0
survived=0
not_run=0

while IFS=$'\t' read -r id unit file line class operator old new test status; do
  copy=$out/$id
  log=$out/$id.log
  bench=${test%%/*}
  name=${test#"$bench"}
  name=${name#/}
  echo "run: $id $unit $file:$line $operator, test $test"

  # Copy the tree without history or build output
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./.git --exclude=./build -cf - . | tar -C "$copy" -xf -

  # Find the line, where it was drawn or, if it has moved, as the one line with its text
  current=$(sed -n "${line}p" "$copy/$file" 2>/dev/null | tr '\t' ' ')
  if [ "$current" != "$old" ]; then
    moved=$(tr '\t' ' ' <"$copy/$file" 2>/dev/null | grep -nxF -- "$old" | cut -d: -f1)
    if [ -n "$moved" ] && [ "$(echo "$moved" | wc -l)" -eq 1 ]; then
      echo "run: $id line moved from $line to $moved"
      line=$moved
      current=$old
    fi
  fi
  if [ "$current" != "$old" ]; then
    echo "run: $id line gone"
    record "$id" "line gone"
    not_run=$((not_run + 1))
    continue
  fi
  NEW=$new awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' "$root/$file" >"$copy/$file"

  # Lint only, when asked
  if [ "$lint_only" -eq 1 ]; then
    folders=$(cd "$copy" && ls -d rtl/*/ | sed 's/^/-y /')
    if (cd "$copy" && verilator --lint-only -Wno-fatal -Irtl/include $folders "$(dirname "$file")"/*.v) >"$log" 2>&1; then
      echo "run: $id parses"
    else
      echo "run: $id does not parse, see $log"
      not_run=$((not_run + 1))
    fi
    continue
  fi

  # Run the catching test, which builds the bench first. A top-level test gets a shorter
  # watchdog, because every catching test there runs for well under a millisecond, and an
  # unoptimized build, which compiles in a fraction of the time.
  extra=()
  [ "$bench" = top ] && extra=(WATCHDOG="$watchdog" TOP_OPT="$optimize")
  timeout -k 60 "$limit" make -C "$copy" test-one BENCH="$bench" TEST="$name" "${extra[@]}" \
    </dev/null >"$log" 2>&1
  result=$?
  failed=$(grep -E 'FAIL \(exit [0-9]+' "$log" | grep -cv 'FAIL (exit 124')
  if [ $result -eq 0 ]; then
    outcome=survived
  elif grep -q 'FAIL (no binary)' "$log"; then
    outcome="build error"
  elif [ "$failed" -gt 0 ]; then
    outcome=killed
  elif [ $result -eq 124 ] || [ $result -eq 137 ] || grep -q 'FAIL (exit 124' "$log"; then
    outcome=timeout
  else
    outcome="build error"
  fi

  echo "run: $id $outcome"
  record "$id" "$outcome"
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) not_run=$((not_run + 1)) ;;
  esac
done <<<"$rows"

if [ "$lint_only" -eq 1 ]; then
  echo "mutants: $not_run of $(wc -l <<<"$rows") do not apply or parse"
else
  echo "mutants: $killed killed, $survived survived, $not_run not run (build error or timeout)"
fi
[ "$survived" -eq 0 ] && [ "$not_run" -eq 0 ]
