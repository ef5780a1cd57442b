#!/usr/bin/env bash
# usage: run.sh [build folder] [proof name ...]
# Runs every dv/formal/*.sby (or the named ones) with FORMAL_JOBS at a time and
# FORMAL_TIMEOUT seconds each. Anything but PASS fails.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${1:-$root/build/formal}" && cd "${1:-$root/build/formal}" && pwd)
shift || true
jobs=${FORMAL_JOBS:-4}
limit=${FORMAL_TIMEOUT:-300}

command -v sby > /dev/null || { echo "sby not found"; echo "0 passed, 1 failed"; exit 1; }

if [[ $# -gt 0 ]]; then
  names=("$@")
else
  mapfile -t names < <(cd "$root/dv/formal" && ls -1 *.sby 2> /dev/null | sed "s/\\.sby$//")
fi
[[ ${#names[@]} -gt 0 ]] || { echo "no proofs"; echo "0 passed, 1 failed"; exit 1; }

# first value of an option in a section of the .sby file
sby_field() {
  awk -v section="$2" -v key="$3" '
    /^\[/ { in_section = ($0 == "[" section "]"); next }
    in_section && NF && $0 !~ /^#/ {
      if (key == "") { print; exit }
      if ($1 == key) { print $2; exit }
    }' "$1"
}

run_one() {
  local name=$1 file=$root/dv/formal/$1.sby work=$build/$1 start=$SECONDS rc result
  rm -rf "$work"
  if [[ ! -f $file ]]; then
    result=ERROR
  else
    (cd "$root/dv/formal" && timeout "$limit" sby -f -d "$work" "$name.sby") > "$build/$name.log" 2>&1 < /dev/null
    rc=$?
    if [[ $rc -eq 124 ]]; then
      result=TIMEOUT
    elif [[ -f $work/status ]]; then
      read -r result _ < "$work/status"
    else
      result=ERROR
    fi
  fi
  printf '%s\t%s\t%s\n' "$name" "${result:-ERROR}" "$((SECONDS - start))" > "$build/$name.result"
}

for name in "${names[@]}"; do
  run_one "$name" &
  while (( $(jobs -r | wc -l) >= jobs )); do wait -n; done
done
wait

passed=0
failed=0
printf '%-28s %-6s %-6s %-22s %-8s %s\n' proof mode depth engine result seconds
for name in "${names[@]}"; do
  file=$root/dv/formal/$name.sby
  mode=$(sby_field "$file" options mode 2> /dev/null)
  depth=$(sby_field "$file" options depth 2> /dev/null)
  engine=$(sby_field "$file" engines "" 2> /dev/null)
  IFS=$'\t' read -r _ result seconds < "$build/$name.result"
  [[ $result == PASS ]] && passed=$((passed + 1)) || failed=$((failed + 1))
  printf '%-28s %-6s %-6s %-22s %-8s %s\n' "$name" "${mode:--}" "${depth:--}" "${engine:--}" \
    "$result" "$seconds"
done
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
