#!/usr/bin/env bash
# Run simulation tests and tally the results
#
#   run_tests.sh run BENCH BINARY SEED TEST...   run tests, append to build/results.txt
#   run_tests.sh order BENCH/TEST...             print the names, longest test first
#   run_tests.sh summary                         print the tally, fail on a new failure
#
# A verdict line ends with the test's wall-clock time ("PASS in 12 s"), and build/results.txt
# holds one line of verdict, bench/test and seconds for each test.
set -uo pipefail

results=build/results.txt
mode=$1
shift

# Run one test and print its verdict line
run_one() {
  local bench=$1 binary=$2 seed=$3 test=$4
  local log="build/$bench/$test.log" status line start=$SECONDS
  if [ ! -x "$binary" ]; then
    printf 'test %-8s %-28s FAIL (no binary) in 0 s\n' "$bench" "$test"
    return
  fi
  # shellcheck disable=SC2086
  rm -f "build/$bench/$test.dat"
  timeout 1800 "$binary" +TEST="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"build/$bench/$test.dat" ${RUN_ARGS:-} >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^PASS $test\b" "$log" && ! grep -q "^FAIL" "$log"; then
    line=PASS
  else
    line="FAIL (exit $status, see $log)"
  fi
  printf 'test %-8s %-28s %s in %d s\n' "$bench" "$test" "$line" $((SECONDS - start))
}

# Sort the names bench/test on the input longest first, by their seconds in
# dv/scripts/test_seconds.txt. A test with no time there comes ahead of them, because it may be long.
longest_first() {
  local times=${TEST_SECONDS:-dv/scripts/test_seconds.txt}
  [ -f "$times" ] || times=/dev/null
  awk 'FILENAME != "-" { seconds[$1] = $2; next }
    { print (($0 in seconds) ? seconds[$0] : 1e9), FNR, $0 }' "$times" - |
    sort -k1,1gr -k2,2n | cut -d' ' -f3
}

if [ "$mode" = order ]; then
  printf '%s\n' "$@" | longest_first
  exit 0
fi

# Run the tests of one bench, several at a time, and record the verdicts. Runs of one bench can
# go side by side, so each keeps its verdicts in a file of its own.
if [ "$mode" = run ]; then
  bench=$1 binary=$2 seed=$3
  shift 3
  mkdir -p "build/$bench"
  verdicts=$(mktemp "build/$bench/verdicts.XXXXXX")
  export -f run_one
  export RUN_ARGS

  printf '%s\n' "$@" | sed "s|^|$bench/|" | longest_first | cut -d/ -f2- |
    xargs -P "${JOBS:-4}" -I{} bash -c 'run_one "$@"' _ "$bench" "$binary" "$seed" {} |
    while read -r line; do
      echo "$line"
      read -r _ b t verdict _ <<<"$line"
      seconds=$(awk '{ print $(NF - 1) }' <<<"$line")
      echo "$verdict $b/$t $seconds" >>"$results"
      echo "$verdict" >>"$verdicts"
    done

  # Tally a run of several tests, whose verdict lines may lie far apart
  passed=$(grep -c '^PASS' "$verdicts")
  [ $# -gt 1 ] && echo "$bench: $passed passed, $(($# - passed)) failed of $# tests"
  rm -f "$verdicts"
  exit 0
fi

# Tally against the known-issues list of the README
if [ "$mode" = summary ]; then
  if [ ! -s "$results" ]; then
    echo "0 passed, 0 failed: no test ran"
    exit 1
  fi
  known=$(grep -oE '^- Test `[^`]+`' README.md | sed -E 's/^- Test `([^`]+)`/\1/' || true)
  passed=0 failed=0 known_failed=0 new_failed=0
  while read -r verdict name _; do
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
      if grep -qxF "$name" <<<"$known"; then
        echo "note: $name passes but is listed as a known issue"
      fi
    else
      failed=$((failed + 1))
      if grep -qxF "$name" <<<"$known"; then
        known_failed=$((known_failed + 1))
      else
        new_failed=$((new_failed + 1))
        echo "new failure: $name"
      fi
    fi
  done <"$results"

  # Show the longest tests, which set the length of a run
  echo "longest tests, wall-clock seconds:"
  sort -k3,3nr "$results" | head -10 | awk '{ printf "  %6d s  %-36s %s\n", $3, $2, $1 }'
  echo "$passed passed, $failed failed ($known_failed listed as known issues)"
  [ "$new_failed" -eq 0 ]
  exit $?
fi

echo "usage: run_tests.sh run BENCH BINARY SEED TEST... | order BENCH/TEST... | summary" >&2
exit 2
