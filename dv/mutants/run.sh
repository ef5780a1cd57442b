#!/usr/bin/env bash
# usage: run.sh [build folder] [mutant id ...]
# Results go to <build folder>/results.tsv as killed, survived, build-error,
# timeout, line-gone, no-test, baseline-fails, equivalent (proved by equiv.sh) or
# waived (at most two per table). Only a failing test, an
# assertion or a testbench watchdog on a test that passes unmutated is a kill.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${1:-$root/build/mutants}" && cd "${1:-$root/build/mutants}" && pwd)
shift || true
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
limit=${MUTANT_TIMEOUT:-900}
workers=${MUTANT_WORKERS:-$(nproc)}
jobs=$(( $(nproc) / workers > 0 ? $(nproc) / workers : 1 ))
optimize=${MUTANT_OPT:--O0}
coverage=${MUTANT_COVERAGE:-}
failure='^ERROR|^FAIL |^TEST FAILED|%Error|%Fatal|[Aa]ssertion failed|^[0-9]+ passed, [1-9]'

results=$build/results.tsv
printf 'id\tresult\tseconds\n' > "$results"

# a private tree: mutated copy of rtl/, the rest shared read-only
prepare() {
  local work=$1 file=$2 line=$3 old=$4 new=$5 text indent
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$work/rtl"
  ln -s "$root/dv" "$work/dv"
  ln -s "$root/Makefile" "$work/Makefile"
  [[ -n "$file" ]] || return 0
  # the line may have moved or been reformatted since the draw: take the match nearest to it
  line=$(awk -v old="$old" -v want="$line" '
    BEGIN { gsub(/[ \t]+/, " ", old) }
    { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t); gsub(/[ \t]+/, " ", t)
      if (t == old) { d = NR - want; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } } }
    END { print best }' "$work/$file")
  [[ -n "$line" ]] || return 1
  text=$(sed -n "${line}p" "$work/$file")
  indent=${text%%[![:space:]]*}
  MUT_LINE=$line MUT_TEXT="$indent$new" perl -i -pe '$_ = "$ENV{MUT_TEXT}\n" if $. == $ENV{MUT_LINE}' \
    "$work/$file"
}

# where a row's test runs, set in the caller's locals: its simulator under a build folder,
# its list and its name there (empty for a unit testbench); home node rows use the home's
test_place() {
  local test=$1 file=$2
  if [[ $test == dv/unit/home_* ]]; then
    place=home/unit/${test#dv/unit/home_}/Vunit
    list=$root/dv/tests/cases/${test#dv/unit/}.list
    name=""
  elif [[ $test == dv/unit/* ]]; then
    place=unit/${test#dv/unit/}/Vunit
    list=$root/dv/tests/cases/${test#dv/unit/}.list
    name=""
  elif [[ $file == rtl/fau_home_* ]]; then
    place=home/tb/Vfau_home_tb
    list=$root/dv/tests/cases/home.list
    name=$test
  else
    place=tb/Vfau_tb
    list=$root/dv/tests/cases/top.list
    name=$test
  fi
}

# build the simulator a test needs, echo its path
build_sim() {
  local work=$1 test=$2 file=$3 place list name target
  test_place "$test" "$file"
  target=$work/build/$place
  make -C "$work" BUILD="$work/build" JOBS="$jobs" SIM_OPT="$optimize" "$target" > "$work/build.log" 2>&1 || return 1
  echo "$target"
}

# the log of the same list line from make coverage, echoed when it passed and is newer than every
# source, so that CI does not run an unmutated test twice
coverage_log() {
  local test=$1 file=$2 place list name seed log
  [[ -n $coverage ]] || return 1
  test_place "$test" "$file"
  read -r name seed _ < <(awk -v t="$name" 't == "" || $1 == t {print; exit}' "$list")
  log=$coverage/${place%/*}/logs/${name}_${seed:-}.log
  [[ -n ${seed:-} && -f $log ]] || return 1
  [[ -z $(find "$root/rtl" "$root/dv" "$root/Makefile" -newer "$log" -print -quit) ]] || return 1
  grep -qE '^(TEST PASSED|[1-9][0-9]* passed, 0 failed)$' "$log" && ! grep -qE "$failure" "$log" || return 1
  echo "$log"
}

# run the test, echo passed, failed, timeout, no-test or exit-N
run_test() {
  local work=$1 test=$2 sim=$3 file=$4 place list name seed extra rc log pid
  log=$work/${5:-test}.log
  test_place "$test" "$file"
  read -r _ seed extra < <(awk -v t="$name" 't == "" || $1 == t {print; exit}' "$list")
  [[ -n "${seed:-}" ]] || { echo no-test; return; }

  # The run is stopped at its first failure line, which already decides the result. Its
  # output is line buffered so that the line is seen while the test still runs.
  # the log exists before the watch below greps it
  : > "$log"
  # shellcheck disable=SC2086
  stdbuf -oL -eL timeout "$limit" "$sim" +TEST="$name" +verilator+rand+reset+2 +verilator+seed+"$seed" $extra \
    > "$log" 2>&1 < /dev/null &
  pid=$!
  while kill -0 "$pid" 2> /dev/null; do
    if grep -qE "$failure" "$log"; then
      kill "$pid" 2> /dev/null
      break
    fi
    sleep 0.5
  done
  wait "$pid"
  rc=$?
  if grep -qE "$failure" "$log"; then
    echo failed
  elif [[ $rc -eq 124 ]]; then
    echo timeout
    echo failed
  elif [[ $rc -eq 0 ]]; then
    echo passed
  else
    echo "exit-$rc"
  fi
}

# one mutant, or the unmutated baseline of a test when the id is a test name
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 block_file=${7:-$2} work result start=$SECONDS sim
  work=$build/${id//\//_}
  if ! prepare "$work" "$file" "$line" "$old" "$new"; then
    result=line-gone
  elif ! sim=$(build_sim "$work" "$test" "$block_file"); then
    result=build-error
  else
    result=$(run_test "$work" "$test" "$sim" "$block_file")
  fi
  rm -rf "$work/rtl" "$work/build"
  printf '%s\t%s\t%s\n' "$id" "$result" "$((SECONDS - start))"
}

rows=$(awk -F'\t' '$1 ~ /^M[0-9]+$/' "$table")
if [[ $# -gt 0 ]]; then
  rows=$(awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")' <<< "$rows")
fi
[[ -n "$rows" ]] || { echo "no mutant rows"; exit 1; }

# baselines first, unmutated: one build per testbench, then each test on it
declare -A baseline
declare -A bench_tests
tests=$(cut -f7 <<< "$rows" | grep -vE '^(waived|equivalent):' | sort -u)
for test in $tests; do
  block_file=$(awk -F'\t' -v t="$test" '$7 == t {print $3; exit}' <<< "$rows")
  if [[ $test == dv/unit/* ]]; then
    bench=${test#dv/unit/}
  elif [[ $block_file == rtl/fau_home_* ]]; then
    bench=home
  else
    bench=top
  fi
  bench_tests[$bench]+="$test $block_file "
done

run_base() {
  local work=$build/base_$1 sim test block_file log
  shift
  prepare "$work" "" "" "" ""
  sim=$(build_sim "$work" "$1" "$2") || sim=""
  while [[ $# -gt 0 ]]; do
    test=$1
    block_file=$2
    shift 2
    if [[ -z $sim ]]; then
      printf '%s\tbuild-error\n' "$test" > "$build/base_${test//\//_}.result"
    elif log=$(coverage_log "$test" "$block_file"); then
      printf '%s\tpassed\t%s\n' "$test" "${log#"$root"/}" > "$build/base_${test//\//_}.result"
    else
      printf '%s\t%s\n' "$test" "$(run_test "$work" "$test" "$sim" "$block_file" "${test//\//_}")" \
        > "$build/base_${test//\//_}.result" &
      while (( $(jobs -r | wc -l) >= workers )); do wait -n; done
    fi
  done
  wait
  rm -rf "$work/rtl" "$work/build"
}

for bench in "${!bench_tests[@]}"; do
  # shellcheck disable=SC2086
  run_base "$bench" ${bench_tests[$bench]} &
  while (( $(jobs -r | wc -l) >= workers )); do wait -n; done
done
wait
for test in $tests; do
  IFS=$'\t' read -r _ result log < "$build/base_${test//\//_}.result"
  baseline[$test]=$result
  echo "baseline $test: $result${log:+ in $log}"
done

# mutants, a few at a time
while IFS=$'\t' read -r id unit file line old new test; do
  if [[ $test == waived:* || $test == equivalent:* ]]; then
    printf '%s\t%s\t0\n' "$id" "${test%%:*}" > "$build/$id.result"
    continue
  fi
  if [[ ${baseline[$test]} != passed ]]; then
    printf '%s\tbaseline-fails\t0\n' "$id" > "$build/$id.result"
    continue
  fi
  run_one "$id" "$file" "$line" "$old" "$new" "$test" > "$build/$id.result" &
  while (( $(jobs -r | wc -l) >= workers )); do wait -n; done
done <<< "$rows"
wait

while IFS=$'\t' read -r id unit _ _ _ _ test; do
  IFS=$'\t' read -r _ result seconds < "$build/$id.result"
  case $result in
    failed) result=killed ;;
    passed) result=survived ;;
  esac
  printf '%s\t%s\t%s\n' "$id" "$result" "$seconds" >> "$results"
  printf '%-4s %-7s %-12s %s\n' "$id" "$unit" "$result" "$test"
done <<< "$rows"

awk -F'\t' 'NR > 1 {n[$2]++} END {for (r in n) printf "%s %d\n", r, n[r]}' "$results" | sort
awk -F'\t' 'NR > 1 {rows++; if ($2 == "waived") waived++; else if ($2 != "killed" && $2 != "equivalent") bad = 1}
  END {exit bad || rows == 0 || waived > 2}' "$results"
