#!/usr/bin/env bash
# Checks of make check, run side by side
set -uo pipefail
cd "$(dirname "$0")/../.."

jobs=${JOBS:-4}
seed=${SEED:-1}
logs=build/check
side_nice=${CHECK_NICE:-10}
side_jobs=$(((jobs + 1) / 2))
formal_jobs=$(((jobs + 3) / 4))
begin=$SECONDS

rm -rf "$logs"
mkdir -p "$logs"
rm -f build/results.txt

# Run one step, show its lines as they come, and keep its log, status and time
step() {
  local name=$1 start=$SECONDS status
  shift
  echo "check: $name started at $((start - begin)) s"
  "$@" 2>&1 | tee "$logs/$name.log"
  status=${PIPESTATUS[0]}
  echo "$status $((start - begin)) $((SECONDS - start))" >"$logs/$name.status"
  echo "check: $name ended with status $status after $((SECONDS - start)) s"
  return "$status"
}

# Run the top-level build and then its tests on every core at the normal priority, because
# they are the longest chain. Lint, elab and the formal tasks are short and run beside them.
# The unit benches and the mutants run at a lower priority, so that they take mostly idle
# cores, and their job counts cap what they hold in memory. Their share is not cut further,
# because a test starved for the 30-minute limit of run_tests.sh fails.
step top-build make -s build/top/obj/Vpgt_tb_top JOBS="$jobs" &
top_build=$!
step formal make -s formal JOBS="$formal_jobs" SEED="$seed" &
formal=$!
(
  step lint make -s lint JOBS="$jobs"
  step elab make -s elab
) &
lint_chain=$!
step mutants nice -n "$side_nice" make -s mutants JOBS="$jobs" &
mutants=$!
step unit-tests nice -n "$side_nice" make -s test-units JOBS="$side_jobs" SEED="$seed" &
unit_tests=$!

# Run the top-level tests, longest first
wait "$top_build"
step top-tests make -s test-bench BENCH=top JOBS="$jobs" SEED="$seed"

# Tally the tests, then take coverage from their data
wait "$unit_tests"
step test-summary dv/scripts/run_tests.sh summary
step coverage make -s coverage
wait "$lint_chain" "$formal" "$mutants"

# Report every step with its start and length, and fail if one failed or left no status
failed=0
echo "check: summary, step, start and length in seconds, verdict"
for name in lint elab top-build unit-tests formal mutants top-tests test-summary coverage; do
  if [ -f "$logs/$name.status" ]; then
    read -r status started seconds <"$logs/$name.status"
  else
    status=none started=- seconds=-
  fi
  if [ "$status" = 0 ]; then
    verdict=passed
  else
    verdict="FAILED (status $status, see $logs/$name.log)"
    failed=$((failed + 1))
  fi
  printf 'check: %-12s %6s %6s  %s\n' "$name" "$started" "$seconds" "$verdict"
done

# Repeat the summary line of each step
for name in lint elab formal test-summary coverage mutants; do
  grep -hE '^(lint|elab|formal|mutants): (passed|failed|no latch|[0-9]+ )|^[0-9]+ passed, [0-9]+ failed|^coverage: (line|branch|cover|passed|below)' \
    "$logs/$name.log" 2>/dev/null | sed 's/^/check: /'
done
echo "check: $((SECONDS - begin)) s in all, $failed steps failed"
[ "$failed" -eq 0 ]
