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
macros="dv/macros/fakeram7_128x64.sv dv/macros/fakeram_256x64.sv"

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
echo $rtl $sva $macros -f $tb_list | tr ' ' '\n' > "$out/rtl.args"

# A checker that probes signals inside its unit cannot bind to the netlist, so it
# is left out. The score, sorter and broadcast checkers see only the ports of their
# unit and stay, bound to the wrapper.
declare -A inside=(
  [dec]=ashl_dec_chk
  [lat]=ashl_lat_chk
  [regs]=ashl_regs_chk
  [model]=ashl_model_chk
  [mon]=ashl_mon_chk
  [rx]=ashl_rx_chk
  [feat]=ashl_feat_chk
  [xform]=ashl_xform_chk
  [tree_engine]=ashl_tree_chk
)
gate=()
for unit in "$@"; do
  base=${unit%_casc}
  netlist=build/gate/$unit/flat.v
  [ -s "$netlist" ] || { echo "gate: $netlist missing"; exit 1; }
  rtl=$(grep -v "/ashl_$base\.sv$" <<< "$rtl")
  [ -z "${inside[$base]:-}" ] || sva=$(grep -v "/${inside[$base]}\.sv$" <<< "$sva")
  gate+=("+define+ASHL_${base^^}_NETLIST_CASCADE=$([ "$unit" = "$base" ] && echo 0 || echo 1)")
  gate+=("$netlist" "dv/gate/ashl_${base}_gate.sv")
done
echo $rtl $sva "${gate[@]}" $macros -f $tb_list | tr ' ' '\n' > "$out/gate.args"

# Every checker instance of the RTL build that this build lacks is named, also those
# bound inside a replaced unit, which would otherwise drop out unseen
dv/gate/checkers.py "gate $(IFS=+; echo "$*")" "$out" $top "$out/rtl.args" "$out/gate.args" |
  tee "$out/checkers.txt"

# The C++ is compiled without optimization to shorten the build, because the cases
# run here are short. An elaboration $error, such as a wrapper's check of the build of
# its netlist, must stop the build, which -Wno-fatal alone would not do.
rm -f "$out/V$top"
verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -Werror-USERERROR \
  -j 2 --build-jobs 2 --output-groups 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -O1 -Mdir "$out" -f "$out/gate.args" \
  --top-module $top > "$out/build.log" 2>&1 || { tail -30 "$out/build.log"; echo "gate: testbench build failed"; exit 1; }
