#!/usr/bin/env bash
# Run every top-level case in dv/tests/cases: run_all.sh [build dir]
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:-build}
jobs=${JOBS:-$(nproc)}
cd "$root" || exit 1

results=$(ls dv/tests/cases/*.json | sort |
  SIMULATOR=$build/tb/Vtb_top CASC_SIMULATOR=$build/tb_casc/Vtb_casc_top \
    xargs -P "$jobs" -n 1 dv/tb/run_case.sh)
sort <<< "$results"

# Known issues, reported but not counted
known=0
while read -r name; do
  [ -n "$name" ] || continue
  if grep -q "^case $name: FAIL" <<< "$results"; then
    echo "top: case $name fails, listed as a known issue"
    known=$((known + 1))
  fi
done < dv/tests/known_issues.txt

passed=$(grep -c ': PASS$' <<< "$results")
total=$(ls dv/tests/cases/*.json | wc -l)
echo "top: $passed passed, $((total - passed - known)) failed"
[ $((passed + known)) -eq "$total" ]
