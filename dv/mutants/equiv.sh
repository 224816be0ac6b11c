#!/usr/bin/env bash
# Equivalence proof of a surviving mutant: equiv.sh ID TOP FILELIST
set -euo pipefail
cd "$(dirname "$0")/../.."
id=$1
top=$2
filelist=$3
work=build/eqy/$id
rm -rf "$work"
mkdir -p "$work"
source syn/filelist.sh
files=$(list_files "$filelist" | tr '\n' ' ')

# Mutated copy of the sources
IFS=$'\t' read -r _ _ file line _ old new _ < <(grep -P "^$id\t" dv/mutants/mutants.tsv)
for f in $files; do
  mkdir -p "$work/copy/$(dirname "$f")"
  cp "$f" "$work/copy/$f"
done
python3 dv/mutants/apply.py "$work/copy/$file" "$line" "$old" "$new" || { echo "$id: line gone"; exit 1; }

# The RAM macros stay black boxes on both sides
for shape in fakeram7_128x64:7 fakeram_256x64:8; do
  printf '(* blackbox *) module %s (input clk, input ce_in, input we_in, input [%d:0] addr_in, input [63:0] wd_in, output [63:0] rd_out); endmodule\n' \
    "${shape%%:*}" "$((${shape##*:} - 1))"
done > "$work/macros.sv"

cat > "$work/equiv.eqy" <<EQY
[gold]
read_slang --top $top $PWD/$work/macros.sv $(for f in $files; do printf '%s ' "$PWD/$f"; done)
prep -flatten -top $top
memory -nomap
opt_clean

[gate]
read_slang --top $top $PWD/$work/macros.sv $(for f in $files; do printf '%s ' "$PWD/$work/copy/$f"; done)
prep -flatten -top $top
memory -nomap
opt_clean

[strategy sat]
use sat
depth 4
EQY
# Identical netlists after clean-up settle the question without eqy
for side in gold gate; do
  base=$PWD
  [ "$side" = gold ] || base=$PWD/$work/copy
  TMPDIR=/tmp yosys -q -p "read_slang --top $top $PWD/$work/macros.sv $(for f in $files; do printf '%s ' "$base/$f"; done);
    prep -flatten -top $top; memory -nomap; opt_clean -purge; attrmap -remove src; attrmap -modattr -remove src;
    write_rtlil $PWD/$work/$side.il" > "$work/$side.log" 2>&1 || { tail -5 "$work/$side.log"; echo "$id: not proved"; exit 1; }
done
if cmp -s "$work/gold.il" "$work/gate.il"; then
  echo "$id: proved equivalent ($top, identical netlists after clean-up)"
  exit 0
fi

(cd "$work" && TMPDIR=/tmp timeout 1800 eqy -f equiv.eqy > eqy.log 2>&1) || true
if grep -q "Successfully proved designs equivalent" "$work"/equiv/logfile.txt "$work/eqy.log" 2>/dev/null; then
  echo "$id: proved equivalent ($top)"
else
  tail -5 "$work/eqy.log"
  echo "$id: not proved"
  exit 1
fi
