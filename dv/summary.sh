#!/usr/bin/env bash
# Sum the per-test result lines of a CI run
set -uo pipefail
results=$1
known=$(dirname "$0")/tests/known_issues.txt
passed=0
failed=0
for unit in secded rx sort feat tree xform lat regs casc mon play; do
  [ -f "$results/unit_$unit.log" ] || { echo "summary: no result for unit $unit"; failed=$((failed + 1)); }
done
[ -f "$results/model.log" ] || { echo "summary: no result for the model self-test"; failed=$((failed + 1)); }
[ -f "$results/top.log" ] || { echo "summary: no result for the top-level cases"; failed=$((failed + 1)); }
for log in trk_model trk_unit_match trk_unit_comb trk_unit_fit trk_top; do
  [ -f "$results/$log.log" ] || { echo "summary: no result $log of the track trigger"; failed=$((failed + 1)); }
done

for log in "$results"/*.log; do
  line=$(grep -E '^[a-z_]+: [0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [ -z "$line" ]; then
    echo "summary: $(basename "$log") has no result line"
    failed=$((failed + 1))
    continue
  fi
  name=${line%%:*}
  p=$(sed -E 's/.*: ([0-9]+) passed.*/\1/' <<< "$line")
  f=$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<< "$line")
  if [ "$f" -gt 0 ] && grep -qx "$name" "$known" 2>/dev/null; then
    echo "summary: $name has $f failing checks, listed as a known issue"
    f=0
  fi
  [ "$f" -gt 0 ] && echo "summary: $line"
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "test: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
