#!/usr/bin/env bash
# Tree unit testbench with the engine netlist in place of the RTL engine
set -euo pipefail
out=${1:?usage: dv/gate/unit_tree.sh OUTDIR ENGINES}
engines=${2:?usage: dv/gate/unit_tree.sh OUTDIR ENGINES}
source dv/gate/build.sh

# Netlist from dv/gate/prep.sh
netlist=build/gate/tree_engine/flat.v
[ -s "$netlist" ] || { echo "gate: $netlist missing"; exit 1; }
mkdir -p "$out"

# RTL of the engine and its checker out, netlist and wrapper in. The checker
# binds to engine signals that the netlist no longer has.
grep -v -e '^\s*$' dv/unit/tree/tb.f > "$out/rtl.args"
echo "-GENGINES=$engines" >> "$out/rtl.args"
{
  grep -v -e '/ashl_tree_chk\.sv$' -e '/ashl_tree_\(engine\|ram\|ffile\|level\|load\|window\)\.sv$' "$out/rtl.args"
  echo "$netlist"
  echo dv/gate/ashl_tree_engine_gate.sv
} > "$out/gate.args"
dv/gate/checkers.py "gate tree bench" "$out" tb_tree "$out/rtl.args" "$out/gate.args" | tee "$out/checkers.txt"

rm -f "$out/sim.log"
gate_build "$out" tb_tree dv/gate/gate.vlt

# Random initial state and seed, as in make test
status=0
"$out/Vtb_tree" +verilator+rand+reset+2 +verilator+seed+1 > "$out/sim.log" 2>&1 || status=$?
tail -3 "$out/sim.log"
[ "$status" = 0 ] && grep -q '^tree: [1-9][0-9]* passed, 0 failed$' "$out/sim.log"
