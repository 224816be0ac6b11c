#!/usr/bin/env bash
# Generate and simulate top-level cases: run_case.sh <case|path/to/case.json>...
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
status=0
cd "$root" || exit 1
. dv/tb/simulate.sh

for argument in "$@"; do
  name=$(basename "$argument" .json)
  json=$argument
  [ -f "$json" ] || json=dv/tests/cases/$name.json
  out=build/cases/$name
  mkdir -p "$out"

  simulator=$(case_simulator "$name" "$json")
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

  result=$(simulate_case "$name" "$json")
  echo "$result"
  case $result in
    *": PASS") ;;
    *) status=1 ;;
  esac
done

exit $status
