#!/usr/bin/env bash
# usage: coverage.sh <coverage build folder> <unit>...
set -uo pipefail
shopt -s nullglob

build=${1:?coverage build folder}
shift
minimum=90
command -v verilator_coverage > /dev/null || { echo "verilator_coverage not found" >&2; exit 1; }

# run every list
status=0
lists=(dv/tests/cases/top.list)
rm -rf "$build/tb/logs" "$build"/unit/*/logs "$build/report"
for unit in "$@"; do
  lists+=("dv/tests/cases/$unit.list")
  COVERAGE=1 dv/run_tests.sh "$build/unit/$unit/Vunit" "dv/tests/cases/$unit.list" \
    "$build/unit/$unit/logs" || status=1
done
COVERAGE=1 dv/run_tests.sh "$build/tb/Vfau_tb" dv/tests/cases/top.list "$build/tb/logs" || status=1

runs=$(cat "${lists[@]}" | grep -cvE '^[[:space:]]*(#|$)')
files=("$build"/tb/logs/*.dat "$build"/unit/*/logs/*.dat)
if [[ ${#files[@]} -ne $runs ]]; then
  echo "ERROR: ${#files[@]} coverage files for $runs runs" >&2
  exit 1
fi

# merge
mkdir -p "$build/report"
verilator_coverage --write "$build/report/runs.dat" "${files[@]}" || exit 1

# The instance path is dropped, so a point counts once whether a unit testbench or the
# top level reached it. Only rtl/*.sv is kept.
LC_ALL=C sed -e "s/\x01h\x02[^']*//" "$build/report/runs.dat" \
  | LC_ALL=C grep -E "^C '.f.rtl/[a-z0-9_]+\.sv.|^#" > "$build/report/rtl_raw.dat"
verilator_coverage --write "$build/report/rtl.dat" "$build/report/rtl_raw.dat" || exit 1
verilator_coverage --annotate "$build/report/annotated" --annotate-min 1 \
  "$build/report/rtl.dat" > /dev/null || exit 1

# per file and overall
summary() {
  verilator_coverage "$1" | awk -v name="$2" '
    ($1 == "line" || $1 == "branch") && match($0, /\( *[0-9]+\/ *[0-9]+\)/) {
      pair = substr($0, RSTART + 1, RLENGTH - 2)
      gsub(/ /, "", pair)
      split(pair, count, "/")
      hit[$1] = count[1]
      all[$1] = count[2]
    }
    END {
      if (!(("line" in all) && ("branch" in all))) exit 1
      printf "%-22s %8s %11s %8s %11s\n", name,
        all["line"] ? sprintf("%.1f%%", 100 * hit["line"] / all["line"]) : "-", hit["line"] "/" all["line"],
        all["branch"] ? sprintf("%.1f%%", 100 * hit["branch"] / all["branch"]) : "-", hit["branch"] "/" all["branch"]
    }'
}

printf '%-22s %20s %20s\n' file lines branches
for source in rtl/*.sv; do
  name=$(basename "$source")
  LC_ALL=C grep -E "^C '.f.rtl/$name.|^#" "$build/report/rtl.dat" > "$build/report/file.dat"
  [[ $(wc -l < "$build/report/file.dat") -gt 1 ]] || continue
  summary "$build/report/file.dat" "$name" || { echo "ERROR: no figure for $name" >&2; exit 1; }
done
total=$(summary "$build/report/rtl.dat" overall) || { echo "ERROR: no overall figure" >&2; exit 1; }
echo "$total"

# both figures against the target
read -r _ _ line _ branch <<< "$total"
if ! [[ $line =~ ^[0-9]+/[1-9][0-9]*$ && $branch =~ ^[0-9]+/[1-9][0-9]*$ ]]; then
  echo "ERROR: cannot read the overall figure" >&2
  exit 1
fi
if (( ${line%/*} * 100 < minimum * ${line#*/} || ${branch%/*} * 100 < minimum * ${branch#*/} )); then
  echo "ERROR: line or branch coverage under ${minimum}%" >&2
  status=1
fi
exit $status
