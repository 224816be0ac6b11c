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

# Messages go to stderr, because most figures are read through $(...)
fail() { echo "pnr_report: $top: $*" >&2; exit 1; }
for file in "$results/6_final.odb" "$results/6_final.spef" "$logs/2_1_floorplan.log" "$logs/5_2_route.log" \
  "$reports/5_route_drc.rpt"; do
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
timeout "${SIGNOFF_TIMEOUT:-3600}" openroad -no_init -no_splash -exit "$work/signoff.tcl" > "$work/signoff.log" 2>&1 ||
  { status=$?; tail -20 "$work/signoff.log"; fail "signoff timing step failed with status $status (124 is a time-out)"; }

# Every figure must match its pattern in full. An unconstrained slack would
# print as a 43-digit INF, so a slack gets at most six digits before the point.
number='[0-9]+(\.[0-9]+)?'
sci='[0-9]\.[0-9]+e[-+][0-9]+'
field() {
  local value
  value=$(awk -v key="$1" '$1 == "result" && $2 == key { print $3 }' "$work/signoff.log")
  [[ $value =~ $2 ]] || fail "$1 figure '$value' in $work/signoff.log is not of the form $2"
  echo "$value"
}
slack='^-?[0-9]{1,6}\.[0-9]$'
wc_setup=$(field wc_setup "$slack")
bc_hold=$(field bc_hold "$slack")
bc_setup=$(field bc_setup "$slack")
wc_hold=$(field wc_hold "$slack")
nets=$(field nets '^[0-9]+$')
unrouted=$(field unrouted '^[0-9]+$')
macros=$(field macros '^[0-9]+$')
[ "$nets" -gt 0 ] || fail "no signal net in $results/6_final.odb"

line=$(grep '^Design area' "$work/signoff.log" || true)
[[ $line =~ ^Design\ area\ ($number)\ um\^2\ ($number)%\ utilization\.$ ]] ||
  fail "design area line '$line' in $work/signoff.log not understood"
area=${BASH_REMATCH[1]}
util=${BASH_REMATCH[3]}
line=$(grep '^Total ' "$work/signoff.log" || true)
[[ $line =~ ^Total\ +$sci\ +$sci\ +$sci\ +($sci)\ +100\.0%$ ]] ||
  fail "total power line '$line' in $work/signoff.log not understood"
power=${BASH_REMATCH[1]}

# A SPEF cut short still reads without a warning and times the nets it lost
# without parasitics, so it must hold a D_NET for every signal net.
spef_nets=$(grep -c '^\*D_NET' "$results/6_final.spef" || true)
[ "$spef_nets" -ge "$nets" ] || fail "$results/6_final.spef holds $spef_nets of $nets signal nets"

# Router violations after the last detailed route iteration, which the
# router's own report must list too
drc=$(awk '/Number of violations = [0-9]+/ { count = $NF; sub(/\.$/, "", count); done = 0 }
  /Complete detail routing/ { done = 1 }
  END { if (done) print count }' "$logs/5_2_route.log")
[[ $drc =~ ^[0-9]+$ ]] || fail "no violation count of a completed detailed route in $logs/5_2_route.log"
listed=$(grep -c '^violation type:' "$reports/5_route_drc.rpt" || true)
[ "$listed" = "$drc" ] || fail "violation count $drc in $logs/5_2_route.log but $listed in $reports/5_route_drc.rpt"

cells=$( (grep -E '^ +[0-9]+ +[0-9.E+]+ cells$' "$reports/synth_stat.txt" || true) | tail -1 | awk '{print $1}')
[ -n "$cells" ] || fail "no cell count in $reports/synth_stat.txt"

# A slack printed as -0.0 was negative before rounding
verdict=met
for value in "$wc_setup" "$bc_hold" "$bc_setup" "$wc_hold"; do
  [[ $value != -* ]] || verdict=missed
done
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
