#!/usr/bin/env bash
# Generate and simulate track trigger cases: run_case.sh <case|path/to/case.json>...
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
simulator=${TRK_SIMULATOR:-build/trk_tb/Vtb_trk_top}
cases=${TRK_CASE_DIR:-build/trk_cases}
status=0
cd "$root" || exit 1

for argument in "$@"; do
  name=$(basename "$argument" .json)
  json=$argument
  [ -f "$json" ] || json=dv/tests/cases/trk/$name.json
  out=$cases/$name
  rm -rf "$out"
  mkdir -p "$out"
  latency=""

  if [ ! -x "$simulator" ]; then
    result="case $name: FAIL ($simulator is not built)"
  elif ! python3 dv/trk/model/gen_case.py "$json" "$out" >"$out/gen.log" 2>&1; then
    result="case $name: FAIL (generator failed, see $out/gen.log)"
  else
    # Verilator takes a zero seed as a request for a random one
    seed=$(awk '$1 == "seed" { print $2 }' "$out/meta.txt")
    seed=$(( ${seed:-1} & 0x7fffffff ))
    [ "$seed" -ne 0 ] || seed=1

    "$simulator" +case="$out" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$out/coverage.dat" >"$out/sim.log" 2>&1
    code=$?
    result=$(grep -m1 "^case $name: " "$out/sim.log")
    if [ -z "$result" ]; then
      reason=$(grep -m1 -E '^%Error|Assertion failed' "$out/sim.log")
      result="case $name: FAIL (${reason:-no result line}, see $out/sim.log)"
    elif [ "$code" -ne 0 ] && [ "$result" = "case $name: PASS" ]; then
      result="case $name: FAIL (simulator exit status $code, see $out/sim.log)"
    fi
    latency=$(grep '^latency: ' "$out/sim.log" | sed 's/^/  /')
  fi

  # One write per case, so that cases run side by side do not mix their lines
  if [ -n "$latency" ]; then
    printf '%s\n%s\n' "$result" "$latency"
  else
    printf '%s\n' "$result"
  fi
  [ "$result" = "case $name: PASS" ] || status=1
done

exit $status
