#!/usr/bin/env bash
# Sign-off figures of a piece laid out by syn/pnr.sh
set -euo pipefail
top=${1:?usage: syn/pnr_report.sh TOP}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/pnr_$top
results=$work/results/asap7/$top/pnr
logs=$work/logs/asap7/$top/pnr
reports=$work/reports/asap7/$top/pnr
summary=$work/summary.txt
rm -f "$summary"

fail() { echo "pnr_report: $top: $*"; exit 1; }
for file in "$results/6_final.odb" "$results/6_final.spef" "$logs/2_1_floorplan.log" "$logs/5_2_route.log"; do
  [ -f "$file" ] || fail "missing $file"
done

# The finish report gives one worst hold slack over both corners, so we
# time the routed database again per corner, with the libraries the flow
# read and the constraints as committed.
liberty=$(grep -E '^read_liberty -corner (WC|BC) ' "$logs/2_1_floorplan.log" || true)
grep -q ' WC ' <<< "$liberty" && grep -q ' BC ' <<< "$liberty" || fail "no WC and BC libraries in $logs/2_1_floorplan.log"
cat > "$work/signoff.tcl" <<TCL
define_corners WC BC
$liberty
read_db $results/6_final.odb
read_sdc $root/syn/constraints.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

proc worst {delay corner} {
  set ends [find_timing_paths -path_delay \$delay -scenes \$corner -sort_by_slack -group_path_count 1]
  if {[llength \$ends] == 0} { error "no \$delay path at \$corner" }
  return [format %.1f [sta::time_sta_ui [[lindex \$ends 0] slack]]]
}
puts "result wc_setup [worst max WC]"
puts "result bc_hold [worst min BC]"
puts "result bc_setup [worst max BC]"
puts "result wc_hold [worst min WC]"

set signal 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[\$net isSpecial] || [\$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [\$net getITerms]] + [llength [\$net getBTerms]] < 2} { continue }
  incr signal
  if {[\$net getWire] eq "NULL"} { incr unrouted }
}
puts "result nets \$signal"
puts "result unrouted \$unrouted"
puts "result macros [llength [get_cells -filter "ref_name =~ fakeram*"]]"
report_design_area
report_power -scene WC

report_checks -path_delay max -scenes WC -fields {fanout} -digits 1
report_checks -path_delay min -scenes BC -fields {fanout} -digits 1
TCL
openroad -no_init -no_splash -exit "$work/signoff.tcl" > "$work/signoff.log" 2>&1 ||
  { tail -20 "$work/signoff.log"; fail "signoff timing step failed"; }

field() {
  local value
  value=$(awk -v key="$1" '$1 == "result" && $2 == key { print $3 }' "$work/signoff.log")
  [ -n "$value" ] || fail "no $1 figure in $work/signoff.log"
  echo "$value"
}
wc_setup=$(field wc_setup)
bc_hold=$(field bc_hold)
bc_setup=$(field bc_setup)
wc_hold=$(field wc_hold)
nets=$(field nets)
unrouted=$(field unrouted)
macros=$(field macros)
read -r area util < <(awk '/^Design area/ { sub("%", "", $5); print $3, $5 }' "$work/signoff.log") || true
[ -n "${util:-}" ] || fail "no design area line in $work/signoff.log"
power=$(awk '$1 == "Total" && NF >= 5 { print $(NF-1) }' "$work/signoff.log" | head -1)
[ -n "$power" ] || fail "no total power line in $work/signoff.log"

# Router violations after the last detailed route iteration
drc=$( (grep -E 'Number of violations = [0-9]+' "$logs/5_2_route.log" || true) | tail -1 | sed -E 's/.*violations = ([0-9]+).*/\1/')
[ -n "$drc" ] || fail "no violation count in $logs/5_2_route.log"

cells=$( (grep -E '^ +[0-9]+ +[0-9.E+]+ cells$' "$reports/synth_stat.txt" || true) | tail -1 | awk '{print $1}')
[ -n "$cells" ] || fail "no cell count in $reports/synth_stat.txt"

verdict=met
awk -v a="$wc_setup" -v b="$bc_hold" -v c="$bc_setup" -v d="$wc_hold" \
  'BEGIN { exit !(a < 0 || b < 0 || c < 0 || d < 0) }' && verdict=missed
[ "$unrouted" = 0 ] && [ "$drc" = 0 ] || verdict=missed

{
  printf '%-24s %8s %6s %6s %10s %9s %9s %9s %9s %7s %6s %10s %s\n' piece cells macros util% area_um2 \
    wc_setup bc_hold bc_setup wc_hold nets unrt drc power_W
  printf '%-24s %8s %6s %6s %10s %9s %9s %9s %9s %7s %6s %10s %s\n' "$top" "$cells" "$macros" "$util" \
    "$area" "$wc_setup" "$bc_hold" "$bc_setup" "$wc_hold" "$nets" "$unrouted" "$drc" "$power"
  echo "verdict $verdict"
} > "$summary"
cat "$summary"
[ "$verdict" = met ]
