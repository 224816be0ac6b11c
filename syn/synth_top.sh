#!/usr/bin/env bash
# Full-size synthesis and slow-corner timing of a top, one tree engine definition at a time.
# Usage: syn/synth_top.sh TOP FILELIST
set -euo pipefail
top=$1
filelist=$2
engine=ashl_tree_engine
units="rx sort feat bcast tree score xform dec lat model regs mon"
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/synth_$top
platform=$FLOW_HOME/platforms/asap7
cd "$root"

[ -f "$filelist" ] || { echo "synth: file list $filelist for $top not found"; exit 1; }
rm -rf "$work"
mkdir -p "$work"

files=$(grep -v -e '^\s*$' -e '^\s*//' -e '^\s*#' "$filelist" | sed "s|^|$root/|" | tr '\n' ' ')
export SYN_FILES="$files" SYN_DIR=$root/syn TMPDIR=/tmp NUM_CORES=${NUM_CORES:-2}

# Run one ORFS yosys step; the flow variant names the result folder
flow() {
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$work" FLOW_VARIANT="$1" TOP="$2" "${@:3}"
}

# The engine is synthesized once, flat, and the rest of the top keeps
# one level of hierarchy per unit so that the cell counts can be split.
# Both yosys runs go side by side.
flow engine $engine do-yosys-canonicalize do-yosys > "$work/engine.log" 2>&1 &
engine_job=$!

export SYNTH_BLACKBOXES=$engine
flow top "$top" do-yosys-canonicalize > "$work/top.log" 2>&1 || {
  tail -30 "$work/top.log"
  echo "synth: elaboration of $top failed"
  exit 1
}
top_results=$work/results/asap7/$top/top
keep=$(grep -o -E "^module \\\\ashl_($(echo $units | tr ' ' '|'))\\\$[^ ]*" "$top_results/1_1_yosys_canonicalize.rtlil" |
  sed 's/^module \\//' | tr '\n' ' ')
echo "synth: units kept as hierarchy: $keep" > "$work/summary.txt"

SYNTH_KEEP_MODULES="$keep" flow top "$top" do-yosys >> "$work/top.log" 2>&1 || {
  tail -30 "$work/top.log"
  echo "synth: synthesis of $top failed"
  exit 1
}

wait $engine_job || {
  tail -30 "$work/engine.log"
  echo "synth: synthesis of $engine failed"
  exit 1
}
engine_results=$work/results/asap7/$engine/engine

# Engine alone: internal paths, then a timing model of its ports; the
# model generation ignores the port delays of the constraints.
cat > "$work/sta.tcl" <<TCL
foreach lib [glob $platform/lib/NLDM/*_RVT_SS_nldm*.lib* $platform/lib/NLDM/fakeram7_128x64.lib $platform/lib/NLDM/fakeram_256x64.lib] {
  read_liberty \$lib
}
read_verilog $engine_results/1_2_yosys.v
link_design $engine
read_sdc $root/syn/constraints.sdc
puts "== $engine register to register"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -group_path_count 3 -digits 1
puts "== $engine worst internal slack"
report_worst_slack -max -digits 1
write_timing_model -library_name ${engine}_model $work/$engine.lib

puts "== $top"
read_liberty $work/$engine.lib
read_verilog $top_results/1_2_yosys.v
link_design $top
read_sdc $root/syn/constraints.sdc
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -unique_paths_to_endpoint -digits 1
report_checks -path_delay min -group_path_count 3 -digits 1
puts "worst setup slack [format %.1f [worst_slack -max]]"
puts "worst hold slack [format %.1f [worst_slack -min]]"
puts "setup tns [format %.1f [total_negative_slack -max]]"
puts "engine instances [llength [get_cells -hierarchical -filter "ref_name == $engine"]]"
TCL
sta -no_init -exit "$work/sta.tcl" > "$work/sta.log" 2>&1 || { tail -20 "$work/sta.log"; echo "synth: sta failed"; exit 1; }

# Cell counts per unit from the yosys statistics of each run
count() {
  awk -v module="$2" '
    /^=== / { name = $2; next }
    name == module && /^ +[0-9]+ +[0-9.E+-]+ +cells$/ { print $1; exit }
    name == module && /Number of cells:/ { print $NF; exit }
  ' "$1"
}
engine_stat=$work/reports/asap7/$engine/engine/synth_stat.txt
top_stat=$work/reports/asap7/$top/top/synth_stat.txt
engine_cells=$(count "$engine_stat" "$engine")
instances=$(awk '/^engine instances/ {print $3}' "$work/sta.log")
[ -n "$engine_cells" ] && [ -n "$instances" ] || { echo "synth: no engine cell count"; exit 1; }
{
  echo "unit cells"
  echo "$engine $engine_cells each, $instances instances"
  total=$((engine_cells * instances))
  for module in $top $keep; do
    cells=$(count "$top_stat" "$module")
    [ -n "$cells" ] || { echo "synth: no cell count for $module in $top_stat"; exit 1; }
    echo "${module%%\$*} $cells"
    total=$((total + cells))
  done
  echo "total $total"
  grep -E "^worst|^setup tns" "$work/sta.log"
  awk '/== .* worst internal slack/ {getline; print "engine internal " $0}' "$work/sta.log"
} >> "$work/summary.txt"
grep -q "^worst setup slack" "$work/summary.txt" || { echo "synth: no slack figure in $work/sta.log"; exit 1; }
cat "$work/summary.txt"
