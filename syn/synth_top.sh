#!/usr/bin/env bash
# Full-size synthesis and slow-corner timing of a top, stitched from one netlist per unit
set -euo pipefail

# A variable set on the command line of our make (TOP=...) would reach the
# flow make through MAKEFLAGS and override the piece being built, so we drop them.
unset MAKEFLAGS MAKEOVERRIDES MFLAGS
top=${1:?usage: syn/synth_top.sh TOP FILELIST [glue]}
filelist=${2:?usage: syn/synth_top.sh TOP FILELIST [glue]}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/synth_$top
platform=$FLOW_HOME/platforms/asap7
cd "$root"
source syn/filelist.sh
[ -f "$filelist" ] || { echo "synth: file list $filelist for $top not found"; exit 1; }

# Unit module, shell, file list and CASCADE setting of each distinct unit
units="ashl_rx ashl_rx_syn syn/rx/rx.f 0
ashl_sort ashl_sort_syn syn/sort/sort.f 0
ashl_feat ashl_feat_syn syn/feat/feat.f 0
ashl_bcast ashl_bcast_syn syn/bcast/bcast.f 0
ashl_tree_engine ashl_tree_engine syn/tree/engine.f 0
ashl_xform ashl_xform_syn syn/xform/xform.f 0
ashl_lat ashl_lat_syn syn/lat/lat.f 0"
case $top in
  ashl_bdt_top)
    units="$units
ashl_score ashl_score_syn syn/score/score.f 0
ashl_dec ashl_dec_syn syn/dec/dec.f 0
ashl_model ashl_model_syn syn/model/model.f 0
ashl_regs ashl_regs_syn syn/regs/regs.f 0
ashl_mon ashl_mon_syn syn/mon/mon.f 0" ;;
  ashl_bdt_cascade_top)
    units="$units
ashl_score ashl_score_casc_syn syn/score/score_casc.f 0
ashl_model ashl_model_syn syn/model/model.f 1
ashl_regs ashl_regs_syn syn/regs/regs.f 1
ashl_mon ashl_mon_syn syn/mon/mon.f 1" ;;
  *) echo "synth: no unit list for $top"; exit 1 ;;
esac
mkdir -p "$work"

# SYNTH_JOBS yosys runs of this worktree at a time (two unless set), each of two
# threads, and a new one only with 8 GB free
available_gb() { awk '/^MemAvailable:/ {print int($2 / 1048576)}' /proc/meminfo; }
running() {
  for pid in $(pgrep -f 'yosys.bin .*synth'); do
    readlink "/proc/$pid/cwd" || true
  done | grep -c "^$root/build/" || true
}
wait_for_slot() {
  while [ "$(running)" -ge "${SYNTH_JOBS:-2}" ] || [ "$(available_gb)" -le 8 ]; do sleep 20; done
}

# Glue: the top with every unit as a black box. The engine has flat ports and
# is left out by slang, the others are elaborated and then emptied.
glue_units=$(awk '$1 != "ashl_tree_engine" {print $1}' <<< "$units" | tr '\n' ' ')
export TOP=$top SYN_DIR=$root/syn TMPDIR=/tmp NUM_CORES=2 WORK_HOME=$work FLOW_VARIANT=glue
SYN_FILES=$(list_files "$filelist" | sed "s|^|$root/|" | tr '\n' ' ')
export SYN_FILES
export SYNTH_BLACKBOXES=ashl_tree_engine SYN_UNITS="$glue_units" SYN_UNIT_MODE=blackbox
export SYNTH_CANONICALIZE_TCL=$root/syn/unit_names.tcl
glue=$work/results/asap7/$top/glue/1_2_yosys.v
if [ -s "$glue" ] && [ -z "$(find $SYN_FILES "$root"/syn/unit_names.tcl "$root"/syn/config.mk -newer "$glue")" ]; then
  echo "synth: $top glue netlist is up to date, synthesis not run again"
else
  wait_for_slot
  rm -rf "$work/results" "$work/logs" "$work/reports" "$work/objects"
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    do-yosys-canonicalize do-yosys > "$work/glue.log" 2>&1 || {
    tail -30 "$work/glue.log"
    echo "synth: synthesis of the $top glue failed"
    exit 1
  }
fi

# Glue only
[ "${3:-}" = glue ] && exit 0

# Units. An up-to-date netlist of make synth-units is used as it is. The black-box
# settings of the glue must not reach a unit run, which would empty the unit.
unset SYNTH_BLACKBOXES SYN_UNITS SYN_UNIT_MODE SYNTH_CANONICALIZE_TCL
while read -r unit shell list cascade; do
  wait_for_slot
  CASCADE=$cascade NUM_CORES=2 syn/unit_timing.sh "$shell" "$list" "$unit" > "$work/$unit.log" 2>&1 &
  sleep 10
done <<< "$units"
wait
failed=0
while read -r unit shell list cascade; do
  tail -1 "$work/$unit.log"
  grep -q "^unit_timing: $unit cells" "$work/$unit.log" || failed=1
done <<< "$units"
[ $failed = 0 ] || { echo "synth: a unit run failed, see $work/<unit>.log"; exit 1; }

# Stitched top: the glue netlist with a timing model per unit. The black
# boxes carry their parameters, which OpenSTA cannot read, so we drop them.
# They are the defaults of each unit run (the 24 engines have one set).
awk '
  /^  [A-Za-z_][A-Za-z0-9_$]* #\($/ { cell = $1; skip = 1; next }
  skip && /^  \) / { sub(/^  \)/, "  " cell); skip = 0; print; next }
  skip { next }
  { print }' "$glue" > "$work/glue.v"
models() {
  while read -r unit shell list cascade; do
    variant=unit
    [ "$cascade" = 1 ] && variant=casc
    echo "$root/build/syn_${shell}_$variant/$unit${1:-}.lib"
  done <<< "$units" | tr '\n' ' '
}
cat > "$work/sta.tcl" <<TCL
foreach lib [glob $platform/lib/NLDM/*_RVT_SS_nldm*.lib*] {
  read_liberty \$lib
}
foreach lib {$(models)} {
  read_liberty \$lib
}
read_verilog $work/glue.v
link_design $top
read_sdc $root/syn/constraints.sdc
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -unique_paths_to_endpoint -digits 1
puts "== between units and glue registers"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -group_path_count 10 -endpoint_path_count 1 -unique_paths_to_endpoint -digits 1
puts "worst setup slack [format %.1f [worst_slack -max]]"
puts "setup tns [format %.1f [total_negative_slack -max]]"
puts "glue cells [llength [get_cells -hierarchical -filter {ref_name =~ *_ASAP7_*}]]"
foreach unit {$(awk '{print $1}' <<< "$units" | tr '\n' ' ')} {
  puts "instances \$unit [llength [get_cells -hierarchical -filter "ref_name == \$unit"]]"
}
TCL
sta -no_init -exit "$work/sta.tcl" > "$work/sta.log" 2>&1 || { tail -20 "$work/sta.log"; echo "synth: sta failed"; exit 1; }

# Hold at the fast corner. No hold buffers are placed before layout, so
# paths from the input ports, whose minimum delay is zero, are reported apart.
cat > "$work/sta_bc.tcl" <<TCL
foreach lib [glob $platform/lib/NLDM/*_RVT_FF_nldm*.lib*] {
  read_liberty \$lib
}
foreach lib {$(models _bc)} {
  read_liberty \$lib
}
read_verilog $work/glue.v
link_design $top
read_sdc $root/syn/constraints.sdc
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 -unique_paths_to_endpoint -digits 1
puts "worst hold slack [format %.1f [worst_slack -min]]"
puts "hold tns [format %.1f [total_negative_slack -min]]"
puts "== between units and glue registers"
report_checks -path_delay min -from [all_registers -clock_pins] -to [all_registers -data_pins] -group_path_count 10 -endpoint_path_count 1 -unique_paths_to_endpoint -digits 1
set paths [find_timing_paths -path_delay min -from [all_registers -clock_pins] -to [all_registers -data_pins] -sort_by_slack -group_path_count 1]
puts "worst hold slack between units [format %.1f [get_property [lindex \$paths 0] slack]]"
set failing [find_timing_paths -path_delay min -from [all_registers -clock_pins] -to [all_registers -data_pins] -slack_max 0 -group_path_count 100000 -endpoint_path_count 1]
puts "hold endpoints below zero between units [llength \$failing]"
set failing [find_timing_paths -path_delay min -slack_max 0 -group_path_count 100000 -endpoint_path_count 1]
puts "hold endpoints below zero [llength \$failing]"
TCL
sta -no_init -exit "$work/sta_bc.tcl" > "$work/sta_bc.log" 2>&1 || { tail -20 "$work/sta_bc.log"; echo "synth: sta at BC failed"; exit 1; }
grep -q "^worst setup slack" "$work/sta.log" && grep -q "^worst hold slack" "$work/sta_bc.log" &&
  grep -q "^worst hold slack between units" "$work/sta_bc.log" ||
  { echo "synth: no slack figure in $work/sta.log or $work/sta_bc.log"; exit 1; }
if grep -E "not found|Creating black box" "$work/sta.log" "$work/sta_bc.log"; then
  echo "synth: the stitched $top has a unit or pin without a model"
  exit 1
fi

# Cells: each unit times its instances, plus the glue
{
  printf "%-18s %9s %9s %10s %15s %9s\n" unit instances cells total "unit slack ps" "syn min"
  total=$(awk '/^glue cells/ {print $3}' "$work/sta.log")
  glue_cells=$total
  while read -r unit shell list cascade; do
    count=$(awk -v unit="$unit" '$1 == "instances" && $2 == unit {print $3}' "$work/sta.log")
    read -r cells slack minutes < <(awk '/^unit_timing: .* cells/ {print $4, $11, $(NF-1)}' "$work/$unit.log")
    [ "$count" -ge 1 ] || { echo "synth: no instance of $unit in the $top glue"; exit 1; }
    printf "%-18s %9d %9d %10d %15s %9s\n" "$unit" "$count" "$cells" $((count * cells)) "$slack" "$minutes"
    total=$((total + count * cells))
  done <<< "$units"
  printf "%-18s %9d %9d %10d\n" glue 1 "$glue_cells" "$glue_cells"
  printf "%-18s %9s %9s %10d\n" total "" "" "$total"
  grep -E "^worst setup slack|^setup tns" "$work/sta.log"
  grep -E "^worst hold slack|^hold tns|^hold endpoints" "$work/sta_bc.log" | sed 's/$/ (BC)/'
  awk '/^Startpoint:/ {print "worst path from " $2} /^Endpoint:/ {print "worst path to " $2; exit}' "$work/sta.log"
  awk '/^== between units/ {found = 1} found && /^Startpoint:/ {print "worst path between units from " $2}
       found && /^Endpoint:/ {print "worst path between units to " $2} found && /slack \(/ {print "worst slack between units " $1; exit}' "$work/sta.log"
  awk '/^Startpoint:/ {print "worst hold path from " $2} /^Endpoint:/ {print "worst hold path to " $2; exit}' "$work/sta_bc.log"
  awk '/^== between units/ {found = 1} found && /^Startpoint:/ {print "worst hold path between units from " $2}
       found && /^Endpoint:/ {print "worst hold path between units to " $2; exit}' "$work/sta_bc.log"
} | tee "$work/summary.txt"
