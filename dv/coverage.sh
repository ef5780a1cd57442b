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

# Cover points are named by checker module and label, covergroup bins by their own path.
# Counts add up over instances and runs.
LC_ALL=C awk -F"'" '
  /^C / {
    delete key
    fields = split($2, field, "\001")
    for (i = 2; i <= fields; i++) {
      split(field[i], pair, "\002")
      key[pair[1]] = pair[2]
    }
    if (key["t"] == "user") name = substr(key["page"], length("v_user/") + 1) "." key["o"]
    else if (key["t"] == "covergroup") name = key["h"]
    else next
    count[name] += $3
  }
  END { for (name in count) print name, count[name] }' "$build/report/runs.dat" \
  | sort > "$build/report/cover_counts.txt"

# every planned point must be in the data and hit, unless excluded with a reason
for list in dv/cover_points.txt dv/cover_exclude.txt; do
  [[ -r $list ]] || { echo "ERROR: $list not found" >&2; exit 1; }
done
echo
awk -v plan=dv/cover_points.txt -v exclusions=dv/cover_exclude.txt '
  function listed(line) { return line !~ /^[[:space:]]*(#|$)/ }
  BEGIN {
    while ((getline line < plan) > 0) {
      if (!listed(line)) continue
      split(line, word, " ")
      order[++points] = word[1]
      planned[word[1]] = 1
    }
    while ((getline line < exclusions) > 0) {
      if (!listed(line)) continue
      split(line, word, " ")
      reason = line
      sub(/^[^[:space:]]+[[:space:]]+/, "", reason)
      if (reason == line || reason == "") { printf "ERROR: exclusion of %s has no reason\n", word[1] > "/dev/stderr"; bad++ }
      if (!(word[1] in planned)) { printf "ERROR: excluded point %s is not planned\n", word[1] > "/dev/stderr"; bad++ }
      excluded[word[1]] = reason
    }
    if (points == 0) { print "ERROR: no planned cover points" > "/dev/stderr"; bad++ }
  }
  { count[$1] = $2 }
  END {
    printf "%-58s %10s\n", "cover point", "hits"
    for (i = 1; i <= points; i++) {
      name = order[i]
      note = ""
      if (!(name in count)) {
        note = "MISSING from the coverage data"
        bad++
      } else if (name in excluded) {
        note = "excluded: " excluded[name]
        if (count[name]) { note = "HIT although " note; bad++ }
      } else if (!count[name]) {
        note = "MISSED"
        bad++
      }
      printf "%-58s %10s  %s\n", name, (name in count) ? count[name] : "-", note
    }
    for (name in count) {
      if (name in planned) continue
      printf "%-58s %10d  not planned%s\n", name, count[name], count[name] ? "" : ", MISSED"
      if (!count[name]) bad++
    }
    if (bad) {
      fflush()
      printf "ERROR: %d cover point problems\n", bad > "/dev/stderr"
      exit 1
    }
  }' "$build/report/cover_counts.txt" || status=1
exit $status
