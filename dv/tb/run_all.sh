#!/usr/bin/env bash
# Run every top-level case in dv/tests/cases: run_all.sh [build dir]
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:-build}
jobs=${JOBS:-$(nproc)}
cd "$root" || exit 1

results=$(ls dv/tests/cases/*.json | sort |
  SIMULATOR=$build/tb/Vtb_top xargs -P "$jobs" -n 1 dv/tb/run_case.sh)
sort <<< "$results"

passed=$(grep -c ': PASS$' <<< "$results")
total=$(ls dv/tests/cases/*.json | wc -l)
echo "top: $passed passed, $((total - passed)) failed"
[ "$passed" -eq "$total" ]
