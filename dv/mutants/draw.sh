#!/usr/bin/env bash
# usage: draw.sh [rows] [table] [block: fau or home]
# Appends rows to the mutant table and never rewrites existing ones.
set -euo pipefail

cd "$(dirname "$0")/../.."
rows=${1:-30}
table=${2:-dv/mutants/mutants.tsv}
block=${3:-fau}

# test that should catch a fault, by unit
declare -A catcher=(
  [ingress]=errors
  [sched]=dv/unit/sched
  [store]=dv/unit/store
  [alu]=rand_all_ops
  [agent]=snoop_random
  [sync]=dv/unit/sync
  [egress]=backpressure
  [regs]=region_change_in_flight
)

# fault operators: perl pattern of the first match and its replacement
patterns=(
  '=='  '!='  '&&'  '\|\|'  "1'b1"  "1'b0"  ' \+ '  ' - '  ' < '  ' > '  ' >= '
  ' &&? [!~]?[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\]|\.[A-Za-z_][A-Za-z0-9_]*)*(?=[ );])'
  ' \|\|? [!~]?[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\]|\.[A-Za-z_][A-Za-z0-9_]*)*(?=[ );])'
  '!(?=[A-Za-z_(])'
)
replacements=(
  '!='  '=='  '||'  '&&'  "1'b0"  "1'b1"  ' - '  ' + '  ' <= '  ' >= '  ' > '
  ''
  ''
  ''
)

files=$(ls rtl/fau_ingress*.sv rtl/fau_sched*.sv rtl/fau_store*.sv rtl/fau_alu*.sv \
           rtl/fau_agent*.sv rtl/fau_sync*.sv rtl/fau_egress.sv rtl/fau_regs*.sv)

# the home node's units and the top-level test of each
if [[ $block == home ]]; then
  catcher=(
    [ingress]=rand_few_lines
    [table]=rand_few_lines
    [sf]=dv/unit/home_sf
    [snoop]=rand_few_lines
    [data]=rand_few_lines
    [mem]=rand_few_lines
    [regs]=regs_access
  )
  files=$(ls rtl/fau_home_ingress*.sv rtl/fau_home_table*.sv rtl/fau_home_sf*.sv rtl/fau_home_snoop*.sv \
             rtl/fau_home_data*.sv rtl/fau_home_mem*.sv rtl/fau_home_regs*.sv)
fi

if [[ ! -f "$table" ]]; then
  printf '# deliberate test bugs: each row is applied by run.sh to a copy of rtl/, never to rtl/ itself\n' > "$table"
  printf 'id\tunit\tfile\tline\told\tnew\ttest\n' >> "$table"
fi
next=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ {n = substr($1, 2) + 0; if (n > m) m = n} END {print m + 0}' "$table")
taken=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ {print $3 ":" $4}' "$table")

# candidate lines: statements without comments, not declarations, assertions or resets
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for file in $files; do
  awk -v file="$file" '
    /\/\// || /assert|assume|cover|\$error|\$fatal|\$display|rst_n|genvar|^[ \t]*for \(/ { next }
    /^[ \t]*(input|output|inout|logic|wire|parameter|localparam|typedef|import|module|endmodule|function)([ \t(;]|$)/ { next }
    {
      text = $0
      sub(/^[ \t]+/, "", text)
      sub(/[ \t]+$/, "", text)
      kind = (text ~ /(^|[^a-z_])(if|case|unique|priority)[ (]|valid|ready|state|stall|grant|hold|busy|pend|full|empty|_en([^a-z_]|$)|enable|match|hit|sel/) ? "control" : "data"
      if (length(text) > 0) print kind "\t" file "\t" NR "\t" text
    }' "$file"
done > "$candidates"

# apply the first match of a random operator that fits the line
mutate() {
  local text=$1 index out
  for index in $(seq 0 $((${#patterns[@]} - 1)) | shuf); do
    out=$(MUT_PATTERN=${patterns[index]} MUT_REPL=${replacements[index]} \
          perl -pe 's/$ENV{MUT_PATTERN}/$ENV{MUT_REPL}/' <<< "$text")
    if [[ "$out" != "$text" ]]; then
      printf '%s' "$out"
      return 0
    fi
  done
  return 1
}

# half the rows from control lines, half from the rest
added=0
for kind in control data; do
  [[ $kind == control ]] && want=$(( (rows + 1) / 2 )) || want=$(( rows / 2 ))
  got=0
  while IFS=$'\t' read -r _ file line text; do
    (( got < want )) || break
    grep -qxF "$file:$line" <<< "$taken" && continue
    new=$(mutate "$text") || continue
    unit=$(basename "$file" .sv)
    unit=${unit#fau_}
    unit=${unit#home_}
    unit=${unit%%_*}
    next=$((next + 1))
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$text" "$new" \
      "${catcher[$unit]}" >> "$table"
    taken+=$'\n'"$file:$line"
    got=$((got + 1))
    added=$((added + 1))
  done < <(grep "^$kind"$'\t' "$candidates" | shuf)
done
echo "$added rows added to $table"
