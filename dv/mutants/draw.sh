#!/usr/bin/env bash
# Draw new mutant rows into mutants.tsv: draw.sh COUNT UNIT... (a folder under rtl/)
set -euo pipefail
cd "$(dirname "$0")/../.."
count=$1
shift
# Control logic rows, half unless CONTROL is set
control_count=${CONTROL:-$((count / 2))}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
pool=$(mktemp)

# Candidate lines: statements with an operator the fault list can change
for unit in "$@"; do
  for file in rtl/"$unit"/*.sv; do
    # MATCH narrows a draw to the files of one part of a folder
    [[ -z "${MATCH:-}" || $(basename "$file") =~ $MATCH ]] || continue
    grep -nE '(==|!=|<=|>=|&&|\|\||[^<>=!]\s[<>]\s|\+|-|&|\||~|!|1'"'"'b[01])' "$file" \
      | grep -vE '^[0-9]+:\s*(//|input|output|logic|localparam|parameter|typedef|import|module|for|\.|assert|cover|assume)' \
      | grep -vE '^[0-9]+:.*\[[^]]*-1:0\]\s+\w+\s*;' \
      | sed "s|^|$unit\t$file\t|" || true
  done
done > "$pool"

# Lines already in the table are not drawn again
if [ -f "$table" ]; then
  awk -F'\t' '/^M/ { print $3 "\t" $4 }' "$table" > "$pool.taken"
  awk -F'\t' 'NR == FNR { taken[$0] = 1; next } { split($3, at, ":"); if (!(($2 "\t" at[1]) in taken)) print }' \
    "$pool.taken" "$pool" > "$pool.free"
  mv "$pool.free" "$pool"
  rm -f "$pool.taken"
fi

control=$(grep -P '\t[0-9]+:.*\b(if|else|case|valid|state|start|armed|lock|count|phase|pending|enable|strobe|sof|eof|rst)' "$pool" | shuf || true)
data=$(grep -vP '\t[0-9]+:.*\b(if|else|case|valid|state|start|armed|lock|count|phase|pending|enable|strobe|sof|eof|rst)' "$pool" | shuf || true)
rm -f "$pool"

[ -f "$table" ] || printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\ttop\n' > "$table"
next=$(($(grep -o "^M[0-9]*" "$table" | tr -d M | sort -n | tail -1 | sed "s/^0*//") + 1))
{
  printf '%s\n' "$control" | sed '/^$/d' | sed 's/^/control\t/'
  printf '%s\n' "$data" | sed '/^$/d' | sed 's/^/data\t/'
} | python3 dv/mutants/fault.py "$next" "$control_count" $((count - control_count)) >> "$table"
