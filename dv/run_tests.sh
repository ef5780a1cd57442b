#!/usr/bin/env bash
# usage: run_tests.sh <simulator> <test list> [log folder] [seconds per test]
# with COVERAGE set, each run writes its coverage file beside its log
set -u

sim=${1:?simulator binary}
list=${2:?test list}
logs=${3:-logs}
limit=${4:-${TEST_TIMEOUT:-600}}

mkdir -p "$logs"
passed=0
failed=0

while read -r name seed extra; do
  [[ -z "$name" || "$name" == \#* ]] && continue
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
    passed=$((passed + 1))
    printf 'PASS  %-26s seed %-6s %4ss %s\n' "$name" "$seed" "$took" "$perf"
  else
    failed=$((failed + 1))
    reason=$(grep -m1 -E '^(ERROR|%Error|TEST FAILED)' "$log")
    [[ $rc -eq 124 ]] && reason="timed out after ${limit}s"
    [[ -z "$reason" ]] && reason="exit code $rc, no result line"
    printf 'FAIL  %-26s seed %-6s %4ss %s\n' "$name" "$seed" "$took" "$reason"
  fi
done < "$list"

echo "$passed passed, $failed failed"
[[ -z "${SUMMARY:-}" ]] || echo "$passed $failed" >> "$SUMMARY"
[[ $failed -eq 0 && $passed -gt 0 ]]
