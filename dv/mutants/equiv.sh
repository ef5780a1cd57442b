#!/usr/bin/env bash
# usage: equiv.sh [build folder] [mutant id ...]
# Proves each row marked equivalent (or the named ones) of MUTANT_TABLE equivalent to the design from
# reset: the row is applied to a copy of its file, the copy's module is renamed, and
# <module>_equiv.sby compares the two.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${1:-$root/build/mutants/equiv}" && cd "${1:-$root/build/mutants/equiv}" && pwd)
shift || true
limit=${FORMAL_TIMEOUT:-300}
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}

prove_one() {
  local id=$1 unit file line old new proof module work start rc result
  IFS=$'\t' read -r _ unit file line old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [[ -n "${file:-}" ]] || { echo "$id: no such row"; return 1; }
  module=$(basename "$file" .sv)
  proof=${module}_equiv
  [[ -f $root/dv/mutants/$proof.sby ]] || { echo "$id: no $proof.sby"; return 1; }

  work=$build/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp "$root"/rtl/*.sv "$root/dv/mutants/$proof.sv" "$root/dv/mutants/$proof.sby" "$work/"

  # the line nearest the drawn one whose text matches, spacing ignored
  line=$(awk -v old="$old" -v want="$line" '
    BEGIN { gsub(/[ \t]+/, " ", old) }
    { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t); gsub(/[ \t]+/, " ", t)
      if (t == old) { d = NR - want; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } } }
    END { print best }' "$root/$file")
  [[ -n "$line" ]] || { echo "$id: line gone"; return 1; }
  MUT_LINE=$line MUT_TEXT="$new" perl -pe '
    if ($. == $ENV{MUT_LINE}) { /^(\s*)/; $_ = "$1$ENV{MUT_TEXT}\n" }' "$root/$file" \
    | sed "s/^module $module\$/module ${module}_mutant/" > "$work/${module}_mutant.sv"
  if cmp -s "$root/$file" <(sed "s/^module ${module}_mutant\$/module $module/" "$work/${module}_mutant.sv"); then
    echo "$id: mutation not applied"
    return 1
  fi

  start=$SECONDS
  (cd "$work" && timeout "$limit" sby -f -d run "$proof.sby") > "$work/sby.log" 2>&1 < /dev/null
  rc=$?
  if [[ $rc -eq 124 ]]; then
    result=TIMEOUT
  elif [[ -f $work/run/status ]]; then
    read -r result _ < "$work/run/status"
  else
    result=ERROR
  fi
  printf '%s %s %s %s\n' "$id" "$proof" "${result:-ERROR}" "$((SECONDS - start))"
  [[ $result == PASS ]]
}

if [[ $# -gt 0 ]]; then
  ids=("$@")
else
  mapfile -t ids < <(awk -F'\t' '$1 ~ /^M[0-9]+$/ && $7 ~ /^equivalent:/ {print $1}' "$table")
fi
[[ ${#ids[@]} -gt 0 ]] || { echo "no equivalent mutants"; exit 0; }

status=0
for id in "${ids[@]}"; do
  prove_one "$id" || status=1
done
exit $status
