#!/usr/bin/env bash
# Build a top-level testbench with the named units as netlists
set -euo pipefail
out=${1:?usage: dv/gate/tb_build.sh OUTDIR UNIT...}
shift
source dv/gate/build.sh
mkdir -p "$out"
case ${TB:-top} in
  top) top=tb_top rtl_list=rtl/ashl_bdt_top.f sva_list=rtl/ashl_bdt_sva.f tb_list=dv/tb/tb.f ;;
  casc) top=tb_casc_top rtl_list=rtl/ashl_bdt_cascade_top.f sva_list=rtl/ashl_bdt_cascade_sva.f tb_list=dv/tb/tb_casc.f ;;
  *) echo "gate: no testbench $TB"; exit 1 ;;
esac
macros="dv/macros/fakeram7_128x64.sv dv/macros/fakeram_256x64.sv"

rtl=$(list_files $rtl_list)
sva=$(list_files $sva_list)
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

# Netlists from dv/gate/prep.sh. A unit named <unit>_casc is the cascade build,
# which replaces <unit>.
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

gate_build "$out" $top
