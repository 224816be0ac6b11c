#!/usr/bin/env bash
# Synthesize one unit with the ASAP7 flow and time it at the slow corner.
# Usage: syn/unit_timing.sh TOP FILELIST   (FILELIST: one source path per line, repo-relative)
# With SYNTH_HIERARCHICAL=1 every module is kept and the cells are listed per module.
set -euo pipefail
top=$1
filelist=$2
root=$(cd "$(dirname "$0")/.." && pwd)
variant=unit
[ "${SYNTH_HIERARCHICAL:-0}" = 1 ] && variant=hier && export SYNTH_MINIMUM_KEEP_SIZE=0
work=$root/build/syn_${top}_$variant
mkdir -p "$work"
cd "$root"

files=$(grep -v -e '^\s*$' -e '^\s*//' -e '^\s*#' "$filelist" | sed "s|^|$root/|" | tr '\n' ' ')
export TOP=$top SYN_FILES="$files" SYN_DIR=$root/syn TMPDIR=/tmp
export WORK_HOME=$work FLOW_VARIANT=$variant NUM_CORES=${NUM_CORES:-$(nproc)}

make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" synth > "$work/synth.log" 2>&1 || {
  tail -30 "$work/synth.log"
  echo "unit_timing: synthesis of $top failed"
  exit 1
}

netlist=$( (ls "$work"/results/asap7/"$top"/$variant/1_synth.v "$work"/results/asap7/"$top"/$variant/1_2_yosys.v 2>/dev/null || true) | head -1)
[ -n "$netlist" ] || { echo "unit_timing: no netlist for $top"; exit 1; }

platform=$FLOW_HOME/platforms/asap7
cat > "$work/sta.tcl" <<TCL
foreach lib [glob $platform/lib/NLDM/*_RVT_SS_nldm*.lib* $platform/lib/NLDM/fakeram7_128x64.lib $platform/lib/NLDM/fakeram_256x64.lib] {
  read_liberty \$lib
}
read_verilog $netlist
link_design $top
read_sdc $root/syn/constraints.sdc
report_checks -path_delay max -group_path_count 3 -fields {slew cap fanout} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
TCL
sta -no_init -exit "$work/sta.tcl" > "$work/sta.log" 2>&1 || { tail -20 "$work/sta.log"; echo "unit_timing: sta failed"; exit 1; }
stat=$work/reports/asap7/$top/$variant/synth_stat.txt
cells=$( (grep -E '^ +[0-9]+ +[0-9.E+]+ cells$' "$stat" || true) | tail -1 | awk '{print $1}')
area=$( (grep -E "Chip area for (top )?module" "$stat" || true) | tail -1 | awk '{printf "%.0f", $NF}')
slack=$(awk '/^worst slack/ {print $NF}' "$work/sta.log")
[ -n "$slack" ] || { echo "unit_timing: no slack figure in $work/sta.log"; exit 1; }
echo "unit_timing: $top cells ${cells:-unknown} area ${area:-unknown} um2 worst setup slack ${slack} ps at 2273 ps (WC, post-synthesis, no wires)"

# Cells of each kept module, summed over the instances of one definition
if [ "$variant" = hier ]; then
  awk '/^=== / { name = $2; sub(/\$.*/, "", name); count[name]++ }
       /^ +[0-9]+ +[0-9.E+-]+ +cells$/ && name != "" { cells[name] += $1; name = "" }
       END { for (n in cells) printf "unit_timing: %-20s %3d instances %8d cells\n", n, count[n], cells[n] }' "$stat" | sort -k5 -n -r
fi
