#!/usr/bin/env bash
# Apply each deliberate test bug of mutants.tsv to a copy and run its test.
# A mutant is killed when its test reports a failure or its cycle watchdog fires;
# a build error or a wall-clock time-out is no kill.
# Usage: dv/mutants/run.sh [ID...]   (default: every row whose test is in CI)
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
table=dv/mutants/mutants.tsv
ci_units=$(cat dv/mutants/ci_units.txt)
work=$root/build/mutants
mkdir -p "$work"
killed=0
survived=0
errors=0

while IFS=$'\t' read -r id unit file line kind old new test; do
  case $id in id | "#"*) continue ;; esac
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then continue; fi
  if [ $# -eq 0 ] && ! grep -qw "$unit" <<< "$ci_units"; then continue; fi

  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  if ! python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new"; then
    echo "$id: ERROR line gone"
    errors=$((errors + 1))
    continue
  fi

  log=$copy/run.log
  timeout 900 make -C "$copy" BUILD=build "$test" > "$log" 2>&1
  status=$?
  if grep -qE '\(build\)|Error-|%Error' "$log"; then
    echo "$id: ERROR build failed ($unit, $test)"
    errors=$((errors + 1))
  elif [ $status -eq 124 ]; then
    echo "$id: ERROR wall-clock time-out ($unit, $test)"
    errors=$((errors + 1))
  elif grep -qE '[1-9][0-9]* failed|FAIL|watchdog' "$copy"/build/results/*.log 2>/dev/null; then
    echo "$id: killed ($unit, $test)"
    killed=$((killed + 1))
  else
    echo "$id: SURVIVED ($unit, $test): $old -> $new"
    survived=$((survived + 1))
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $errors errors"
echo "$killed passed, $((survived + errors)) failed"
[ $((survived + errors)) -eq 0 ]
