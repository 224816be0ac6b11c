#!/usr/bin/env bash
# Rename a unit netlist for simulation, with cells (Icarus) and flattened (Verilator)
set -euo pipefail
unit=${1:?usage: dv/gate/prep.sh UNIT NETLIST OUTDIR [NAME]}
netlist=${2:?usage: dv/gate/prep.sh UNIT NETLIST OUTDIR [NAME]}
out=${3:?usage: dv/gate/prep.sh UNIT NETLIST OUTDIR [NAME]}
name=${4:-${unit}_netlist}
[ -s "$netlist" ] || { echo "gate: no netlist for $unit at $netlist"; exit 1; }
mkdir -p "$out"
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
export TMPDIR=/tmp

# PURGE=1 drops the internal net names of the flattened netlist
purge=
[ "${PURGE:-0}" = 1 ] && purge=-purge

# The netlist keeps the unit under its own name, which the wrapper takes over
yosys -q -l "$out/prep.log" -p "
  read_liberty -lib $lib/fakeram7_128x64.lib $lib/fakeram_256x64.lib
  read_liberty -lib $lib/*_RVT_TT_nldm_2*.lib*
  read_verilog $netlist
  hierarchy -top $unit
  rename $unit $name
  write_verilog -noattr -noexpr $out/cells.v
  design -reset
  read_liberty -lib $lib/fakeram7_128x64.lib $lib/fakeram_256x64.lib
  read_liberty -ignore_miss_func $lib/*_RVT_TT_nldm_2*.lib*
  read_verilog $netlist
  hierarchy -top $unit
  rename $unit $name
  flatten
  opt_clean ${purge}
  write_verilog -noattr $out/flat.v
"

# Verilator refuses a line of more than 40,000 preprocessor tokens, and yosys
# writes each lane port of the broadcast (12,288 bits) as one concatenation.
# Long lines are broken after every comma to stay under that limit.
awk 'length($0) > 20000 { gsub(/ , /, " ,\n") } { print }' "$out/flat.v" > "$out/flat.v.tmp"
mv "$out/flat.v.tmp" "$out/flat.v"
