#!/usr/bin/env bash
# Tree unit testbench with the engine netlist in place of the RTL engine
# Usage: dv/gate/unit_tree.sh OUTDIR ENGINES   (netlist from dv/gate/prep.sh in build/gate/tree_engine)
set -euo pipefail
out=$1
engines=$2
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

rm -f "$out/Vtb_tree" "$out/sim.log"
verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -Werror-USERERROR \
  -j 2 --build-jobs 2 --output-groups 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -O1 -Mdir "$out" dv/gate/gate.vlt -f "$out/gate.args" \
  --top-module tb_tree > "$out/build.log" 2>&1 || { tail -30 "$out/build.log"; echo "gate: tree bench build failed"; exit 1; }

# Random initial state and seed, as in make test
status=0
"$out/Vtb_tree" +verilator+rand+reset+2 +verilator+seed+1 > "$out/sim.log" 2>&1 || status=$?
tail -3 "$out/sim.log"
[ "$status" = 0 ] && grep -q '^tree: [1-9][0-9]* passed, 0 failed$' "$out/sim.log"
