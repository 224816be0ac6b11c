#!/usr/bin/env bash
# Build a top-level testbench with the named units as netlists
# Usage: dv/gate/tb_build.sh OUTDIR UNIT...   (netlists from dv/gate/prep.sh; TB=casc for the cascade testbench)
# A unit named <unit>_casc is the cascade build, which replaces <unit>.
set -euo pipefail
out=$1
shift
mkdir -p "$out"
case ${TB:-top} in
  top) top=tb_top rtl_list=rtl/ashl_bdt_top.f sva_list=rtl/ashl_bdt_sva.f tb_list=dv/tb/tb.f ;;
  casc) top=tb_casc_top rtl_list=rtl/ashl_bdt_cascade_top.f sva_list=rtl/ashl_bdt_cascade_sva.f tb_list=dv/tb/tb_casc.f ;;
  *) echo "gate: no testbench $TB"; exit 1 ;;
esac

# File lists with their nested lists expanded
expand() {
  grep -v -e '^\s*$' "$1" | while read -r line; do
    case $line in
      -f\ *) expand "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done
}
rtl=$(expand $rtl_list)
sva=$(expand $sva_list)

# The tree engine checker is named after the tree
declare -A checker=([tree_engine]=tree)
gate=()
for unit in "$@"; do
  base=${unit%_casc}
  netlist=build/gate/$unit/flat.v
  [ -s "$netlist" ] || { echo "gate: $netlist missing"; exit 1; }
  rtl=$(grep -v "/ashl_$base\.sv$" <<< "$rtl")
  sva=$(grep -v "/ashl_${checker[$base]:-$base}_chk\.sv$" <<< "$sva")
  gate+=("$netlist" "dv/gate/ashl_${unit}_gate.sv")
done

# Checkers bound into a replaced unit are left out, since their probes are gone. The C++
# is compiled without optimization to shorten the build, because the cases run here are short.
rm -f "$out/V$top"
verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
  -j 2 --build-jobs 2 --output-groups 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -O1 -Mdir "$out" $rtl $sva "${gate[@]}" \
  dv/macros/fakeram7_128x64.sv dv/macros/fakeram_256x64.sv -f $tb_list \
  --top-module $top > "$out/build.log" 2>&1 || { tail -30 "$out/build.log"; echo "gate: testbench build failed"; exit 1; }
