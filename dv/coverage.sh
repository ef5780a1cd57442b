#!/usr/bin/env bash
# usage: coverage.sh <coverage build folder> <unit>... [-- <home unit>...]
set -uo pipefail
shopt -s nullglob

build=${1:?coverage build folder}
shift
units=()
while [[ $# -gt 0 && $1 != -- ]]; do
  units+=("$1")
  shift
done
[[ $# -gt 0 ]] && shift
home_units=("$@")
minimum=90
command -v verilator_coverage > /dev/null || { echo "verilator_coverage not found" >&2; exit 1; }

# Every list of make test runs here, so this run also stands as the test run: each list
# adds its counts to the summary, and the known-issue lists run and are reported without
# being counted or merged.
status=0
lists=(dv/tests/cases/top.list)
home_lists=(dv/tests/cases/home.list)
plug_list=dv/tests/cases/home_fau.list
rm -rf "$build/tb/logs" "$build"/unit/*/logs "$build"/home/*/logs "$build"/home/unit/*/logs "$build/report"
rm -f "$build/summary"
run_list() {
  COVERAGE=1 SUMMARY=$build/summary dv/run_tests.sh "$@" || status=1
}
known_list() {
  local list=$1 title=$2
  shift 2
  grep -q '^[a-z]' "$list" || return 0
  echo "$title"
  COVERAGE=1 dv/run_tests.sh "$@" | sed 's/^/  /' || true
}
for unit in "${units[@]}"; do
  lists+=("dv/tests/cases/$unit.list")
  run_list "$build/unit/$unit/Vunit" "dv/tests/cases/$unit.list" "$build/unit/$unit/logs"
done
run_list "$build/tb/Vfau_tb" dv/tests/cases/top.list "$build/tb/logs"
for unit in "${home_units[@]}"; do
  home_lists+=("dv/tests/cases/home_$unit.list")
  run_list "$build/home/unit/$unit/Vunit" "dv/tests/cases/home_$unit.list" "$build/home/unit/$unit/logs"
done
run_list "$build/home/tb/Vfau_home_tb" dv/tests/cases/home.list "$build/home/tb/logs"
run_list "$build/home/plug/Vfau_home_fau_tb" "$plug_list" "$build/home/plug/logs"
known_list dv/tests/cases/home_known.list "known issues, not counted:" \
  "$build/home/tb/Vfau_home_tb" dv/tests/cases/home_known.list "$build/home/known/logs"
known_list dv/tests/cases/home_fau_known.list "known issues of the plugged FAU, not counted:" \
  "$build/home/plug/Vfau_home_fau_tb" dv/tests/cases/home_fau_known.list "$build/home/plug_known/logs"
awk '{p += $1; f += $2} END {printf "%d passed, %d failed\n", p, f}' "$build/summary"

count_runs() { cat "$@" | grep -cvE '^[[:space:]]*(#|$)'; }
runs=$(count_runs "${lists[@]}")
files=("$build"/tb/logs/*.dat "$build"/unit/*/logs/*.dat)
home_runs=$(count_runs "${home_lists[@]}")
home_files=("$build"/home/tb/logs/*.dat "$build"/home/unit/*/logs/*.dat)
plug_runs=$(count_runs "$plug_list")
plug_files=("$build"/home/plug/logs/*.dat)
if [[ ${#files[@]} -ne $runs || ${#home_files[@]} -ne $home_runs || ${#plug_files[@]} -ne $plug_runs ]]; then
  echo "ERROR: ${#files[@]} coverage files for $runs runs of the FAU," \
    "${#home_files[@]} for $home_runs runs of the home node," \
    "${#plug_files[@]} for $plug_runs runs of the plugged FAU" >&2
  exit 1
fi

# The plugged testbench holds both blocks. Its records go to the block whose instance
# they sit in, so that a shared wrapper counts only the instances of its own block.
mkdir -p "$build/report"
verilator_coverage --write "$build/report/plug.dat" "${plug_files[@]}" || exit 1
plug_part() {
  LC_ALL=C awk -v instance="$1" '
    !/^C / { print; next }
    {
      path = $0
      sub(/^.*\001h\002/, "", path)
      sub(/\047.*$/, "", path)
      if (path ~ ("(^|[.])fau_home_fau_tb[.]" instance "([.]|$)")) print
    }' "$build/report/plug.dat" > "$2"
}
plug_part dut "$build/report/plug_fau.dat"
plug_part u_home "$build/report/plug_home.dat"
files+=("$build/report/plug_fau.dat")
home_files+=("$build/report/plug_home.dat")

# The instance path is dropped, so a point counts once whether a unit testbench or the
# top level reached it. Only the block's own files of rtl/ are kept. For the home node the
# parameter values are dropped from the module name too, because the 64 line table
# transactions differ only in their entry number.
merge() {
  local report=$1 pattern=$2 fold=$3
  shift 3
  mkdir -p "$report"
  verilator_coverage --write "$report/runs.dat" "$@" || return 1
  LC_ALL=C sed -e "s/\x01h\x02[^']*//" \
    ${fold:+-e "s/\(\x01page\x02v_[a-z]*\/[a-z0-9_]*\)__[^\x01']*/\1/"} "$report/runs.dat" \
    | LC_ALL=C grep -E "^C '.f.rtl/$pattern\.sv.|^#" > "$report/rtl_raw.dat"
  verilator_coverage --write "$report/rtl.dat" "$report/rtl_raw.dat" || return 1
  verilator_coverage --annotate "$report/annotated" --annotate-min 1 "$report/rtl.dat" > /dev/null
}

merge "$build/report" '[a-z0-9_]+' '' "${files[@]}" || exit 1
merge "$build/report/home" 'fau_home_[a-z0-9_]+' fold "${home_files[@]}" || exit 1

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

# per file and overall, both figures against the target
figures() {
  local report=$1 title=$2 total name
  shift 2
  echo
  printf '%-22s %20s %20s\n' "$title" lines branches
  for source in "$@"; do
    name=$(basename "$source")
    LC_ALL=C grep -E "^C '.f.rtl/$name.|^#" "$report/rtl.dat" > "$report/file.dat"
    [[ $(wc -l < "$report/file.dat") -gt 1 ]] || continue
    summary "$report/file.dat" "$name" || { echo "ERROR: no figure for $name" >&2; return 2; }
  done
  total=$(summary "$report/rtl.dat" overall) || { echo "ERROR: no overall figure" >&2; return 2; }
  echo "$total"

  read -r _ _ line _ branch <<< "$total"
  if ! [[ $line =~ ^[0-9]+/[1-9][0-9]*$ && $branch =~ ^[0-9]+/[1-9][0-9]*$ ]]; then
    echo "ERROR: cannot read the overall figure" >&2
    return 2
  fi
  if (( ${line%/*} * 100 < minimum * ${line#*/} || ${branch%/*} * 100 < minimum * ${branch#*/} )); then
    echo "ERROR: $title line or branch coverage under ${minimum}%" >&2
    return 1
  fi
}

fau_sources=()
for source in rtl/*.sv; do
  [[ $source == rtl/fau_home_* ]] || fau_sources+=("$source")
done
figures "$build/report" FAU "${fau_sources[@]}"
case $? in 0) ;; 1) status=1 ;; *) exit 1 ;; esac
figures "$build/report/home" "home node" rtl/fau_home_*.sv
case $? in 0) ;; 1) status=1 ;; *) exit 1 ;; esac

# Cover points are named by checker module and label, covergroup bins by their own path.
# Counts add up over instances and runs.
cover_counts() {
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
    END { for (name in count) print name, count[name] }' "$1" | sort
}

# every planned point must be in the data and hit, unless excluded with a reason
check_points() {
  local plan=$1 exclusions=$2 counts=$3
  for list in "$plan" "$exclusions"; do
    [[ -r $list ]] || { echo "ERROR: $list not found" >&2; return 1; }
  done
  echo
  awk -v plan="$plan" -v exclusions="$exclusions" '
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
        } else if ((name in excluded) && excluded[name] ~ /^known:/) {
          # a reachable point that no test reaches yet, listed as a known issue and not counted
          note = "MISSED, " excluded[name]
          if (count[name]) { note = "HIT although listed as " excluded[name]; bad++ }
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
    }' "$counts"
}

cover_counts "$build/report/runs.dat" > "$build/report/cover_counts.txt"
cover_counts "$build/report/home/runs.dat" > "$build/report/home/cover_counts.txt"
check_points dv/cover_points.txt dv/cover_exclude.txt "$build/report/cover_counts.txt" || status=1
check_points dv/home_cover_points.txt dv/home_cover_exclude.txt "$build/report/home/cover_counts.txt" \
  || status=1
exit $status
