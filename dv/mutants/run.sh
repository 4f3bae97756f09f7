#!/usr/bin/env bash
# Mutant runner

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
switched=$root/dv/mutants/switched.tsv
out=$root/build/mutants
limit=3600
watchdog=200000
optimize=-O2
jobs=1
seed=1
update=0
lint_only=0
separate=0
dry_run=0

usage() {
  echo "usage: run.sh [--update] [--lint] [--separate] [--dry-run] [--jobs count] [--timeout seconds]" \
    "[--watchdog cycles] [--opt flag] [--table file] [--units list] [id|unit ...]" >&2
  exit 2
}

selected=()
while [ $# -gt 0 ]; do
  case $1 in
    --update) update=1 ;;
    --lint) lint_only=1 ;;
    --separate) separate=1 ;;
    --dry-run) dry_run=1 ;;
    --jobs) jobs=${2:?}; shift ;;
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
mkdir -p "$out/slots"
export root table switched out limit watchdog optimize jobs seed update

# Print an outcome, keep it for the summary and, with --update, write it to the status column.
# The status of a proof row, and the waiver of a waived row that is not killed, hold the
# written reasons of the row, so they are kept.
finish() {
  echo "run: $1 $2"
  echo "$2" >"$out/$1.outcome"
  [ "$update" -eq 1 ] || return 0
  (
    flock 9
    case $(field "$1" status) in
      equivalent*) exit 0 ;;
      waived*) [ "$2" = killed ] || exit 0 ;;
    esac
    awk -F'\t' -v OFS='\t' -v id="$1" -v status="$2" '$1 == id { $10 = status } { print }' "$table" \
      >"$out/table.$1.tmp" && cat "$out/table.$1.tmp" >"$table"
  ) 9>"$out/table.lock"
}

# Give a row's field by name
field() {
  awk -F'\t' -v id="$1" -v column="$2" '
    $1 == "id" { for (i = 1; i <= NF; i++) index_of[$i] = i }
    $1 == id { print $(index_of[column]); exit }' "$table"
}

# Find a row's line: where it was drawn, else the one line with its text, else the
# nearest of several such lines
locate() {
  local file=$1 line=$2 old=$3
  if [ "$(sed -n "${line}p" "$file" 2>/dev/null | tr '\t' ' ')" = "$old" ]; then
    echo "$line"
    return
  fi
  tr '\t' ' ' <"$file" 2>/dev/null | grep -nxF -- "$old" | cut -d: -f1 | awk -v drawn="$line" '
    { distance = $1 > drawn ? $1 - drawn : drawn - $1
      if (best == "" || distance < best) { best = distance; found = $1; tie = 0 }
      else if (distance == best) tie = 1 }
    END { if (found != "" && !tie) print found }'
}

# Copy the tree without history or build output
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$root" --exclude=./.git --exclude=./build -cf - . | tar -C "$1" -xf -
}

# Replace one line of a file
replace_line() {
  TEXT=$3 awk -v n="$2" 'NR == n { print ENVIRON["TEXT"]; next } { print }' "$1" >"$1.new" &&
    mv "$1.new" "$1"
}

# Split bench and test name
bench_of() { echo "${1%%/*}"; }
name_of() {
  local name=${1#"${1%%/*}"}
  echo "${name#/}"
}

# Build top-level copies one at a time and compile each generated file on its own. Each such
# build takes 2 to 3 GiB, and make check runs them beside its own top-level build.
build_lock() {
  local bench=$1 lock status
  shift
  if [ "$bench" = top ]; then
    exec {lock}>"$out/top-build.lock"
    flock "$lock"
    "$@"
    status=$?
    exec {lock}>&-
    return "$status"
  fi
  "$@"
}

# Run a command while holding some of the run's job slots, so that the builds and tests of
# every bench together keep to --jobs processes
hold() {
  local count=$1 index slot status queue
  local -a held
  shift
  [ "$count" -gt "$jobs" ] && count=$jobs

  # Wait for the slots in turn. Without the queue a build that needs several slots is passed
  # again and again by runs that need one, and the shared top-level build can start late.
  exec {queue}>>"$out/slots/queue"
  flock "$queue"
  while :; do
    held=()
    for ((index = 0; index < jobs; index++)); do
      exec {slot}>>"$out/slots/$index"
      if flock -n "$slot"; then
        held+=("$slot")
        [ ${#held[@]} -eq "$count" ] && break
      else
        exec {slot}>&-
      fi
    done
    [ ${#held[@]} -eq "$count" ] && break
    for slot in "${held[@]}"; do exec {slot}>&-; done
    sleep 1
  done
  exec {queue}>&-
  "$@"
  status=$?
  for slot in "${held[@]}"; do exec {slot}>&-; done
  return "$status"
}

# Give the processes of one build, several for the top level, whose C++ takes longest
build_jobs() {
  if [ "$1" = top ]; then echo $((jobs < 4 ? jobs : 4)); else echo $((jobs < 2 ? jobs : 2)); fi
}

# Run one row in a copy of its own
single() {
  local id=$1 unit file line operator old new test bench name copy log current result failed outcome
  unit=$(field "$id" unit)
  file=$(field "$id" file)
  line=$(field "$id" line)
  operator=$(field "$id" operator)
  old=$(field "$id" old)
  new=$(field "$id" new)
  test=$(field "$id" test)
  bench=$(bench_of "$test")
  name=$(name_of "$test")
  copy=$out/$id
  log=$out/$id.log
  echo "run: $id $unit $file:$line $operator, test $test, own build"

  copy_tree "$copy"
  current=$(locate "$copy/$file" "$line" "$old")
  if [ -z "$current" ]; then
    finish "$id" "line gone"
    return
  fi
  [ "$current" != "$line" ] && echo "run: $id line moved from $line to $current"
  replace_line "$copy/$file" "$current" "$new"

  if [ "$lint_only" -eq 1 ]; then
    local folders
    folders=$(cd "$copy" && ls -d rtl/*/ | sed 's/^/-y /')
    if (cd "$copy" && verilator --lint-only -Wno-fatal -Irtl/include $folders "$(dirname "$file")"/*.v) >"$log" 2>&1; then
      echo "run: $id parses"
      echo parses >"$out/$id.outcome"
    else
      echo "run: $id does not parse, see $log"
      echo "does not parse" >"$out/$id.outcome"
    fi
    return
  fi

  # A top-level test gets the short watchdog and the options of the shared build
  build_lock "$bench" hold "$(build_jobs "$bench")" timeout -k 60 "$limit" make -C "$copy" test-one \
    BENCH="$bench" TEST="$name" COVERAGE= JOBS="$(build_jobs "$bench")" WATCHDOG="$watchdog" \
    TOP_OPT="$optimize" TOP_GROUPS=0 </dev/null >"$log" 2>&1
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
  finish "$id" "$outcome"
}

# Give the run arguments of a shared bench and run folder. A top-level run stops at its first
# assertion failure, because any failure fails the test in the end. It also writes its pcap files
# and expected list into its own folder, because rows of one test run side by side and would
# otherwise overwrite each other's files before the pcap check reads them.
bench_arguments() {
  [ "$1" = top ] && echo "+verilator+error+limit+1 +WATCHDOG=$watchdog +OUT=build/$2"
  return 0
}

# Run one catching test in the shared build of its bench with every switch low
control_run() {
  local bench=$1 binary=$2 name=$3 verdict
  verdict=$(cd "$out/shared-$bench" &&
    RUN_ARGS=$(bench_arguments "$bench" "$bench") JOBS=1 \
      hold 1 dv/scripts/run_tests.sh run "$bench" "$binary" "$seed" "$name")
  echo "run: control ${verdict:-test $bench $name gave no verdict}"
  echo "$verdict" >"$out/shared-$bench/control/$name.new"
  mv "$out/shared-$bench/control/$name.new" "$out/shared-$bench/control/$name"
}

# Run one row in the shared build of its bench, with its switch set by a plusarg
switched_run() {
  local bench=$1 binary=$2 id=$3 test name verdict outcome control waited=0
  test=$(field "$id" test)
  name=$(name_of "$test")
  verdict=$(cd "$out/shared-$bench" &&
    RUN_ARGS="$(bench_arguments "$bench" "$id") +PGT_MUTANT_${id}_ON" JOBS=1 \
      hold 1 dv/scripts/run_tests.sh run "$id" "$binary" "$seed" "$name")
  case $verdict in
    *" PASS in "*) outcome=survived ;;
    *"FAIL (exit 124"*) outcome=timeout ;;
    *"FAIL (exit"*) outcome=killed ;;
    *) outcome="build error" ;;
  esac

  # Judge the row only once its control has passed. The control was queued ahead of every
  # row and ends within the test limit of run_tests.sh.
  control=$out/shared-$bench/control/$name
  while [ ! -f "$control" ] && [ "$waited" -lt "$limit" ]; do
    sleep 2
    waited=$((waited + 2))
  done
  if ! grep -q ' PASS in [0-9]* s$' "$control" 2>/dev/null; then
    outcome="control failed"
  fi
  finish "$id" "$outcome"
}

# Run one queued job of a shared build, a control or a row
shared_job() {
  local kind=$1 subject=$2 bench=$3 binary=$4
  if [ "$kind" = control ]; then
    control_run "$bench" "$binary" "$subject"
  else
    switched_run "$bench" "$binary" "$subject"
  fi
}

# Build one copy of a bench that carries every switched row of it, then run the catching tests
# with every switch low as the control and each row with its own switch high, side by side
shared() {
  local bench=$1 ids id file line old text reader current copy log tests binary target declared name
  shift
  ids=()
  copy=$out/shared-$bench
  log=$out/shared-$bench.log
  echo "run: shared $bench build for $*"

  # Take the top-level build lock before the copy, so that the shared build, which serves most
  # rows, is built ahead of the rows that need a build of their own
  if [ "$bench" = top ]; then
    exec 8>"$out/top-build.lock"
    flock 8
  fi
  copy_tree "$copy"

  # Put each row's switched line in place, or in place of the line that its third column names
  for id in "$@"; do
    file=$(field "$id" file)
    line=$(field "$id" line)
    old=$(field "$id" old)
    text=$(awk -F'\t' -v id="$id" '$1 == id { print $2; exit }' "$switched")
    reader=$(awk -F'\t' -v id="$id" '$1 == id { print $3; exit }' "$switched")
    current=$(locate "$copy/$file" "$line" "$old")
    [ -n "$current" ] && [ "$current" != "$line" ] && echo "run: $id line moved from $line to $current"
    if [ -n "$current" ] && [ -n "$reader" ]; then
      current=$(locate "$copy/$file" "$current" "$reader")
      [ -n "$current" ] && echo "run: $id switched at line $current, which reads line $line"
    fi
    if [ -z "$current" ]; then
      finish "$id" "line gone"
      continue
    fi
    replace_line "$copy/$file" "$current" "$text"
    echo "$file $id" >>"$copy/switches"
    ids+=("$id")
  done
  [ ${#ids[@]} -gt 0 ] || return 0

  # Declare the switches after each module header, where every later line can see them
  while read -r file declared; do
    awk -v list="$declared" '
      { print }
      /^module/ { in_header = 1 }
      in_header && /^ *\);/ {
        n = split(list, names, ",")
        for (i = 1; i <= n; i++) {
          printf "  reg pgt_mutant_%s;\n", tolower(names[i])
          printf "  initial pgt_mutant_%s = $test$plusargs(\"PGT_MUTANT_%s_ON\");\n", tolower(names[i]), names[i]
        }
        in_header = 0
      }' "$copy/$file" >"$copy/$file.new" && mv "$copy/$file.new" "$copy/$file"
  done < <(awk '{ list[$1] = list[$1] (list[$1] == "" ? "" : ",") $2 } END { for (f in list) print f, list[f] }' "$copy/switches")

  # Build the bench once
  target=$(make -s --no-print-directory -C "$copy" BENCH="$bench" --eval 'binary-path: ; @echo $(BENCH_BINARY_$(BENCH))' binary-path)
  hold "$(build_jobs "$bench")" timeout -k 60 "$limit" make -s -C "$copy" "$target" COVERAGE= \
    JOBS="$(build_jobs "$bench")" TOP_OPT="$optimize" TOP_GROUPS=0 </dev/null >"$log" 2>&1 8>&-
  if [ "$bench" = top ]; then
    flock -u 8
    exec 8>&-
  fi
  binary=$copy/$target
  if [ -z "$target" ] || [ ! -x "$binary" ]; then
    echo "run: shared $bench build failed, see $log"
    for id in "${ids[@]}"; do finish "$id" "build error"; done
    return
  fi

  # Queue the controls ahead of the rows, so that no row waits long for its verdict
  tests=$(for id in "${ids[@]}"; do name_of "$(field "$id" test)"; done | sort -u | tr '\n' ' ')
  echo "run: shared $bench built, control run of $tests"
  mkdir -p "$copy/control"
  {
    for name in $tests; do echo "control $name"; done
    for id in "${ids[@]}"; do echo "row $id"; done
  } | xargs -P "$jobs" -I{} bash -c 'shared_job $1 "$2" "$3"' _ {} "$bench" "$binary"
}

# Give the processes of one proof
proof_jobs() { echo $((jobs < 2 ? jobs : 2)); }

# List the proof configs of a row
proof_configs() {
  local config
  for config in "$root/dv/mutants/eqy/$1".{eqy,sby,ys}; do
    [ -f "$config" ] && echo "${config#"$root/"}"
  done
}

# Run the equivalence proof of a row, which must pass for the row to count as proved
proof() {
  local id=$1 log=$out/$1.proof.log begin=$SECONDS
  if [ -z "$(proof_configs "$id")" ]; then
    echo "run: $id proof, no config in dv/mutants/eqy"
    finish "$id" "no proof"
    return
  fi
  echo "run: $id proof $(proof_configs "$id" | paste -sd' ')"
  if hold "$(proof_jobs)" "$root/dv/mutants/eqy/prove.sh" --jobs "$(proof_jobs)" --timeout "$limit" "$id" \
    </dev/null >"$log" 2>&1; then
    echo "run: $id proof passed in $((SECONDS - begin)) s"
    finish "$id" proved
  else
    echo "run: $id proof did not pass in $((SECONDS - begin)) s, see $log"
    finish "$id" "proof failed"
  fi
}

export -f finish field locate copy_tree replace_line bench_of name_of build_lock hold build_jobs single \
  bench_arguments \
  control_run switched_run shared_job shared proof_jobs proof_configs proof
export lint_only

# Pick the rows by id or unit, every row of the table when none is named. A row whose status
# begins with equivalent runs its proof, and every other row runs its test, a waived one too.
rows=$(awk -F'\t' -v list="${selected[*]}" '
  BEGIN { n = split(list, words, " "); for (i = 1; i <= n; i++) wanted[words[i]] = 1 }
  /^#/ || $1 == "id" || $1 == "" { next }
  n == 0 || ($1 in wanted) || ($2 in wanted) { print $1, ($10 ~ /^equivalent/ ? "proof" : "test") }' "$table")
[ -n "$rows" ] || { echo "run: no rows match ${selected[*]}" >&2; exit 2; }
total=$(awk -F'\t' '!/^#/ && $1 != "id" && $1 != ""' "$table" | wc -l)
waivers=$(awk -F'\t' '!/^#/ && $1 != "id" && $10 ~ /^waived/ { print $1 }' "$table" | paste -sd' ')
waiver_count=$(wc -w <<<"$waivers")
if [ ${#selected[@]} -eq 0 ]; then
  echo "run: every row of the table, $total rows"
else
  echo "run: $(wc -l <<<"$rows") of $total rows, selected by ${selected[*]}"
fi

# Sort the rows into proofs, shared bench builds and builds of their own. The plain mutants of
# --lint are applied to every row, proof rows among them.
run_ids=()
proofs=()
singles=()
declare -A groups
while read -r id kind; do
  run_ids+=("$id")
  rm -f "$out/$id.outcome"
  if [ "$kind" = proof ] && [ "$lint_only" -eq 0 ]; then
    proofs+=("$id")
    continue
  fi
  bench=$(bench_of "$(field "$id" test)")
  if [ "$separate" -eq 0 ] && [ "$lint_only" -eq 0 ] && [ -f "$switched" ] &&
    awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$switched"; then
    groups[$bench]="${groups[$bench]:-} $id"
  else
    singles+=("$id")
  fi
done <<<"$rows"

# Start the top-level builds first, because they take longest, and the proofs last, because
# no row waits for them
tasks=()
[ -n "${groups[top]:-}" ] && tasks+=("shared top ${groups[top]}")
for id in "${singles[@]}"; do
  [ "$(bench_of "$(field "$id" test)")" = top ] && tasks+=("single $id")
done
for bench in "${!groups[@]}"; do
  [ "$bench" = top ] || tasks+=("shared $bench ${groups[$bench]}")
done
for id in "${singles[@]}"; do
  [ "$(bench_of "$(field "$id" test)")" = top ] || tasks+=("single $id")
done
for id in "${proofs[@]}"; do
  tasks+=("proof $id")
done

# Show the plan of a dry run and check what can be checked without running
if [ "$dry_run" -eq 1 ]; then
  missing=0
  for task in "${tasks[@]}"; do
    read -r kind subject list <<<"$task"
    case $kind in
      shared) echo "run: shared $subject build for $list" ;;
      single) echo "run: $subject test $(field "$subject" test), own build" ;;
      proof)
        configs=$(proof_configs "$subject" | paste -sd' ')
        echo "run: $subject proof ${configs:-missing}"
        [ -n "$configs" ] || missing=$((missing + 1))
        ;;
    esac
  done
  echo "mutants: dry run of ${#run_ids[@]} rows in ${#tasks[@]} tasks, ${#proofs[@]} proofs," \
    "$missing without a proof config, $waiver_count waived rows in the table ($waivers)"
  [ "$missing" -eq 0 ] && [ "$waiver_count" -le 2 ]
  exit
fi

echo "run: ${#run_ids[@]} rows in ${#tasks[@]} tasks, $jobs processes at a time"
start=$SECONDS
printf '%s\n' "${tasks[@]}" | xargs -P "$jobs" -I{} bash -c '$1' _ {}

# Tally every row against its waiver and the survivors listed in the known issues of the README
known=$(grep -oE '^- Mutant M[0-9]+' "$root/README.md" 2>/dev/null | awk '{ print $3 }' || true)
killed=0
proved=0
waived=0
listed=0
failed=0
not_killed=()
for id in "${run_ids[@]}"; do
  outcome=$(cat "$out/$id.outcome" 2>/dev/null || echo "no outcome")
  status=$(field "$id" status)
  case $outcome in
    parses) ;;
    killed)
      killed=$((killed + 1))
      [[ $status == waived* ]] && echo "mutants: note, $id is killed but waived in the table"
      grep -qxF "$id" <<<"$known" && echo "mutants: note, $id is killed but listed as a known issue"
      ;;
    proved)
      proved=$((proved + 1))
      not_killed+=("$id proved")
      ;;
    survived)
      if [[ $status == waived* ]]; then
        waived=$((waived + 1))
        not_killed+=("$id waived")
        echo "mutants: $id survived, waived"
      elif grep -qxF "$id" <<<"$known"; then
        listed=$((listed + 1))
        not_killed+=("$id listed")
        echo "mutants: $id survived, listed as a known issue"
      else
        failed=$((failed + 1))
        not_killed+=("$id survived")
        echo "mutants: $id survived"
      fi
      ;;
    *)
      failed=$((failed + 1))
      not_killed+=("$id $outcome")
      echo "mutants: $id $outcome"
      ;;
  esac
done

if [ "$lint_only" -eq 1 ]; then
  echo "mutants: $failed of ${#run_ids[@]} do not apply or parse"
  [ "$failed" -eq 0 ]
  exit
fi
if [ "$waiver_count" -gt 2 ]; then
  echo "mutants: $waiver_count rows are waived in the table ($waivers), at most 2 may be"
fi

# Give the counts and the rows that were not killed on one line
if [ ${#selected[@]} -eq 0 ]; then
  scope="$total rows"
else
  scope="${#run_ids[@]} of $total rows"
fi
list=none
[ ${#not_killed[@]} -gt 0 ] && list=$(printf '%s, ' "${not_killed[@]}")
echo "mutants: $scope, $killed killed, $proved proved equivalent, $waived waived," \
  "$listed survived (listed), $failed failed, in $(((SECONDS - start) / 60)) min $(((SECONDS - start) % 60)) s." \
  "Not killed: ${list%, }"
if [ "$failed" -eq 0 ] && [ "$waiver_count" -le 2 ]; then
  echo "mutants: passed"
else
  echo "mutants: failed"
  exit 1
fi
