#!/usr/bin/env bash
# usage: run_tests.sh <simulator> <test list> [log folder] [seconds per test]
# with COVERAGE set, each run writes its coverage file beside its log; TEST_JOBS runs
# that many tests side by side (one per core unless set)
set -u

sim=${1:?simulator binary}
list=${2:?test list}
logs=${3:-logs}
limit=${4:-${TEST_TIMEOUT:-600}}
jobs=${TEST_JOBS:-$(nproc)}

mkdir -p "$logs"
results=$(mktemp -d "${TMPDIR:-/tmp}/run_tests.XXXXXX")
trap 'rm -rf "$results"' EXIT

# one test, its result line into the results folder under its place in the list
run_one() {
  local index=$1 name=$2 seed=$3 extra=$4 log start rc took perf reason
  log="$logs/${name}_${seed}.log"
  [[ -z "${COVERAGE:-}" ]] || extra+=" +verilator+coverage+file+$logs/${name}_${seed}.dat"
  start=$SECONDS
  # shellcheck disable=SC2086
  timeout "$limit" "$sim" +TEST="$name" +verilator+rand+reset+2 +verilator+seed+"$seed" $extra \
    > "$log" 2>&1 < /dev/null
  rc=$?
  took=$((SECONDS - start))
  perf=$(grep -h '^PERF ' "$log" | cut -d' ' -f2- | tr '\n' ' ')
  if [[ $rc -eq 0 ]] && grep -qE '^(TEST PASSED|[1-9][0-9]* passed, 0 failed)$' "$log" && ! grep -q '^ERROR' "$log"; then
    printf 'PASS  %-26s seed %-6s %4ss %s\n' "$name" "$seed" "$took" "$perf" > "$results/$index"
  else
    reason=$(grep -m1 -E '^(ERROR|%Error|TEST FAILED)' "$log")
    [[ $rc -eq 124 ]] && reason="timed out after ${limit}s"
    [[ -z "$reason" ]] && reason="exit code $rc, no result line"
    printf 'FAIL  %-26s seed %-6s %4ss %s %s\n' "$name" "$seed" "$took" "$reason" "$perf" > "$results/$index"
  fi
}

count=0
while read -r name seed extra; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  count=$((count + 1))
  run_one "$count" "$name" "$seed" "$extra" &
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
done < "$list"
wait

# results in list order; a run that left no result line counts as failed
passed=0
failed=0
for ((index = 1; index <= count; index++)); do
  if [[ -f $results/$index ]]; then
    cat "$results/$index"
    if grep -q '^PASS' "$results/$index"; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  else
    echo "FAIL  run $index of $list left no result"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[[ -z "${SUMMARY:-}" ]] || echo "$passed $failed" >> "$SUMMARY"
[[ $failed -eq 0 && $passed -gt 0 ]]
