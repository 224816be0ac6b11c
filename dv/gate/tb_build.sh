#!/usr/bin/env bash
# Build the top-level testbench with the named units as netlists
# Usage: dv/gate/tb_build.sh OUTDIR UNIT...   (UNIT: dec, lat, regs, model; netlists from dv/gate/prep.sh)
set -euo pipefail
out=$1
shift
mkdir -p "$out"
rtl=$(grep -v -e '^\s*$' rtl/ashl_bdt_top.f)
sva=$(grep -v -e '^\s*$' rtl/ashl_bdt_sva.f)
gate=()
for unit in "$@"; do
  netlist=build/gate/$unit/flat.v
  [ -s "$netlist" ] || { echo "gate: $netlist missing"; exit 1; }
  rtl=$(grep -v "/ashl_$unit\.sv$" <<< "$rtl")
  sva=$(grep -v "/ashl_${unit}_chk\.sv$" <<< "$sva")
  gate+=("$netlist" "dv/gate/ashl_${unit}_gate.sv")
done

# Checkers bound into a replaced unit are left out, since their probes are gone
rm -f "$out/Vtb_top"
verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
  -j 2 --build-jobs 2 -O1 -Mdir "$out" $rtl $sva "${gate[@]}" \
  dv/macros/fakeram7_128x64.sv dv/macros/fakeram_256x64.sv -f dv/tb/tb.f \
  --top-module tb_top > "$out/build.log" 2>&1 || { tail -30 "$out/build.log"; echo "gate: testbench build failed"; exit 1; }
