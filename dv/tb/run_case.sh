#!/usr/bin/env bash
# Generate and simulate top-level cases: run_case.sh <case|path/to/case.json>...
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
status=0
cd "$root" || exit 1

for argument in "$@"; do
  name=$(basename "$argument" .json)
  json=$argument
  [ -f "$json" ] || json=dv/tests/cases/$name.json
  out=build/cases/$name
  mkdir -p "$out"

  # Cases named casc_ run on the cascade testbench
  simulator=${SIMULATOR:-build/tb/Vtb_top}
  case $name in
    casc_*) simulator=${CASC_SIMULATOR:-build/tb_casc/Vtb_casc_top} ;;
  esac
  if [ ! -x "$simulator" ]; then
    echo "case $name: FAIL ($simulator is not built)"
    status=1
    continue
  fi

  if ! python3 dv/model/gen_case.py "$json" "$out" >"$out/gen.log" 2>&1; then
    echo "case $name: FAIL (generator failed, see $out/gen.log)"
    status=1
    continue
  fi

  # The case seed drives the testbench and the random initial state, and Verilator
  # takes a zero seed as a request for a random one
  seed=$(python3 -c 'import json, sys; print(int(json.load(open(sys.argv[1])).get("seed", 1)) & 0x7fffffff)' "$json")
  [ "$seed" -ne 0 ] || seed=1
  rm -f "$out/coverage.dat"
  "$simulator" +case="$out" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$out/coverage.dat" >"$out/sim.log" 2>&1
  result=$(grep -m1 "^case $name: " "$out/sim.log")
  [ -n "$result" ] || result="case $name: FAIL (no result line, see $out/sim.log)"
  echo "$result"
  case $result in
    *": PASS") ;;
    *) status=1 ;;
  esac
done

exit $status
