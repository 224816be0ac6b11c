#!/usr/bin/env bash
# Random soak on both testbenches: run_soak.sh <seed>... (JOBS in parallel)
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
. dv/tb/simulate.sh
out=build/soak
mkdir -p "$out/cases" "$out/logs"

one_seed() {
  local seed=$1 name top log json simulator case_seed result status crossings redraws start=$SECONDS
  name=$(cd dv/model && python3 -c 'import sys, gen_soak; print(gen_soak.case_name(int(sys.argv[1])))' "$seed")
  log=$out/logs/$name.log
  json=$out/cases/$name.json
  if ! python3 dv/model/gen_soak.py "$seed" "$out/cases" "build/cases/$name" >"$log" 2>&1; then
    echo "seed $seed: none, 0 crossings, 0 redraws, $((SECONDS - start)) s, FAIL (no case drawn, see $log)"
    return
  fi
  top=standalone
  case $name in
    casc_*) top=cascade ;;
  esac
  redraws=$(sed -n 's/.* slots, \([0-9]*\) redraws$/\1/p' "$log")
  crossings=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["slots"])' "$json")

  # The generator has written the case already, so it goes straight to the simulator
  result=$(simulate_case "$name" "$json")
  echo "$result" >>"$log"
  case $result in
    *": PASS") status=PASS ;;
    *) status="FAIL (${result#case $name: })" ;;
  esac
  if [ "$status" != PASS ] && grep -qx "$name" dv/tests/known_issues.txt; then
    status="FAIL, listed as a known issue"
  fi
  echo "seed $seed: $top, $crossings crossings, ${redraws:-0} redraws, $((SECONDS - start)) s, $status"
}
export -f one_seed case_simulator simulate_case
export out

[ $# -gt 0 ] || { echo "usage: run_soak.sh <seed>..."; exit 2; }
results=$(printf '%s\n' "$@" | xargs -P "${JOBS:-4}" -I{} bash -c 'one_seed {}' | sort -t' ' -k2,2n)
echo "$results"

# A seed without a result line counts as failed
passed=$(grep -c ', PASS$' <<<"$results")
known=$(grep -c 'listed as a known issue$' <<<"$results")
failed=$(($# - passed - known))
crossings=$(awk '/^seed /{sum += $4} END {print sum + 0}' <<<"$results")
redraws=$(awk '/^seed /{sum += $6} END {print sum + 0}' <<<"$results")
standalone=$(grep -c ': standalone,' <<<"$results")
cascade=$(grep -c ': cascade,' <<<"$results")
echo "soak: $# seeds ($standalone standalone, $cascade cascade), $crossings crossings, $redraws redraws," \
  "$known failing as known issues"
echo "soak: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
