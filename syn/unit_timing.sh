#!/usr/bin/env bash
# Synthesize one unit with the ASAP7 flow and time it at the slow corner
set -euo pipefail

# A variable set on the command line of our make (TOP=...) would reach the
# flow make through MAKEFLAGS and override the piece being built, so we drop them.
unset MAKEFLAGS MAKEOVERRIDES MFLAGS
top=${1:?usage: syn/unit_timing.sh TOP FILELIST [UNIT]}
filelist=${2:?usage: syn/unit_timing.sh TOP FILELIST [UNIT]}
root=$(cd "$(dirname "$0")/.." && pwd)

# TOP is the unit or its flat-port shell, and UNIT the unit inside the shell.
# The unit is kept as a module of its own, and a timing model of its ports is
# written for syn/synth_top.sh.
unit=${3:-$top}

# Build variant, with every module kept for SYNTH_HIERARCHICAL=1 and the
# shell's CASCADE parameter set for CASCADE=1
variant=unit
if [ "${SYNTH_HIERARCHICAL:-0}" = 1 ]; then
  variant=hier
  export SYNTH_MINIMUM_KEEP_SIZE=0
elif [ "${CASCADE:-0}" = 1 ]; then
  variant=casc
  export VERILOG_TOP_PARAMS="CASCADE 1"
fi
work=$root/build/syn_${top}_$variant
netlist=$work/results/asap7/$top/$variant/1_2_yosys.v
logs=$work/logs/asap7/$top/$variant
cd "$root"
source syn/filelist.sh

sources=$(list_files "$filelist" | sed "s|^|$root/|" | tr '\n' ' ')
export TOP=$top SYN_FILES="$sources" SYN_DIR=$root/syn TMPDIR=/tmp
export WORK_HOME=$work FLOW_VARIANT=$variant NUM_CORES=${NUM_CORES:-$(nproc)}
if [ "$unit" != "$top" ]; then
  export SYN_UNITS=$unit SYNTH_CANONICALIZE_TCL=$root/syn/unit_names.tcl
fi

# A netlist newer than every source and script is used again
if [ -s "$netlist" ] && [ -z "$(find $sources "$filelist" "$root"/syn/unit_names.tcl "$root"/syn/config.mk -newer "$netlist")" ]; then
  echo "unit_timing: $top netlist is up to date, synthesis not run again"
  if [ "$work/summary.txt" -nt "$netlist" ] && [ "$work/$unit.lib" -nt "$netlist" ] &&
    [ "$work/${unit}_bc.lib" -nt "$netlist" ]; then
    cat "$work/summary.txt"
    exit 0
  fi
else
  rm -rf "$work"
  mkdir -p "$work"
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    do-yosys-canonicalize do-yosys > "$work/synth.log" 2>&1 || {
    tail -30 "$work/synth.log"
    echo "unit_timing: synthesis of $top failed"
    exit 1
  }
fi
[ -s "$netlist" ] || { echo "unit_timing: no netlist for $top"; exit 1; }

# Wall time of the two yosys steps, from the flow logs
minutes=$(awk '/^Elapsed time:/ {
    v = $3; sub(/\[.*/, "", v)
    n = split(v, t, ":"); s = 0
    for (i = 1; i <= n; i++) s = s * 60 + t[i]
    total += s
  } END { printf "%.1f", total / 60 }' "$logs"/1_1_yosys_canonicalize.log "$logs"/1_2_yosys.log)

# The unit module is timed, not the shell, so that every port of the unit
# carries the port delays. The model generation ignores those delays.
platform=$FLOW_HOME/platforms/asap7
cat > "$work/sta.tcl" <<TCL
foreach lib [glob $platform/lib/NLDM/*_RVT_SS_nldm*.lib* $platform/lib/NLDM/fakeram7_128x64.lib $platform/lib/NLDM/fakeram_256x64.lib $platform/lib/NLDM/fakeram7_64x256.lib] {
  read_liberty \$lib
}
read_verilog $netlist
link_design $unit
read_sdc $root/syn/constraints.sdc
report_checks -path_delay max -group_path_count 3 -fields {slew cap fanout} -digits 1
puts "== register to register"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -fields {fanout} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
write_timing_model -library_name ${unit}_$variant $work/$unit.lib
TCL
sta -no_init -exit "$work/sta.tcl" > "$work/sta.log" 2>&1 || { tail -20 "$work/sta.log"; echo "unit_timing: sta failed"; exit 1; }
[ -s "$work/$unit.lib" ] || { echo "unit_timing: no timing model for $unit"; exit 1; }

# Fast corner model for the hold check of the stitched top
cat > "$work/sta_bc.tcl" <<TCL
foreach lib [glob $platform/lib/NLDM/*_RVT_FF_nldm*.lib* $platform/lib/NLDM/fakeram7_128x64.lib $platform/lib/NLDM/fakeram_256x64.lib $platform/lib/NLDM/fakeram7_64x256.lib] {
  read_liberty \$lib
}
read_verilog $netlist
link_design $unit
read_sdc $root/syn/constraints.sdc
write_timing_model -library_name ${unit}_${variant}_bc $work/${unit}_bc.lib
TCL
sta -no_init -exit "$work/sta_bc.tcl" > "$work/sta_bc.log" 2>&1 || { tail -20 "$work/sta_bc.log"; echo "unit_timing: sta at BC failed"; exit 1; }
[ -s "$work/${unit}_bc.lib" ] || { echo "unit_timing: no BC timing model for $unit"; exit 1; }

stat=$work/reports/asap7/$top/$variant/synth_stat.txt
counted=$unit
[ "$variant" = hier ] && counted=design
read -r cells area < <(awk -v module="$counted" '
  /^=== / { name = $2; next }
  name == module && /^ +[0-9]+ +[0-9.E+-]+ +cells$/ { cells = $1 }
  name == module && /Chip area for (top )?module/ { printf "%s %.0f\n", cells, $NF; exit }' "$stat")
slack=$(awk '/^worst slack/ {print $NF}' "$work/sta.log")
from=$(awk '/^Startpoint:/ {print $2; exit}' "$work/sta.log")
to=$(awk '/^Endpoint:/ {print $2; exit}' "$work/sta.log")
[ -n "$slack" ] && [ -n "$cells" ] || { echo "unit_timing: no slack or cell figure for $unit in $work"; exit 1; }
echo "unit_timing: $unit cells $cells area $area um2 worst setup slack $slack ps from $from to $to, synthesis $minutes min" |
  tee "$work/summary.txt"

# Cells of each kept module, summed over the instances of one definition
if [ "$variant" = hier ]; then
  awk '/^=== / { name = $2; sub(/\$.*/, "", name); count[name]++ }
       /^ +[0-9]+ +[0-9.E+-]+ +cells$/ && name != "" { cells[name] += $1; name = "" }
       END { for (n in cells) printf "unit_timing: %-20s %3d instances %8d cells\n", n, count[n], cells[n] }' "$stat" | sort -k5 -n -r
fi
