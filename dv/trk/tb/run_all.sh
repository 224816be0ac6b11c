#!/usr/bin/env bash
# Run track trigger cases JOBS at a time: run_all.sh [case.json...], all of dv/tests/cases/trk by default
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
jobs=${JOBS:-$(nproc)}
known_list=dv/tests/trk_known_issues.txt
cd "$root" || exit 1

if [ $# -gt 0 ]; then
  specs=("$@")
else
  mapfile -t specs < <(ls dv/tests/cases/trk/*.json 2>/dev/null | sort)
fi
if [ ${#specs[@]} -eq 0 ]; then
  echo "no track trigger cases in dv/tests/cases/trk"
  echo "0 passed, 1 failed"
  exit 1
fi

outputs=$(mktemp -d)
trap 'rm -rf "$outputs"' EXIT
printf '%s\n' "${specs[@]}" |
  xargs -P "$jobs" -I{} sh -c 'dv/trk/tb/run_case.sh "$1" > "$2/$(basename "$1" .json).out"' _ {} "$outputs"

known() {
  [ -f "$known_list" ] && grep -v '^#' "$known_list" | grep -qx "$1"
}

passed=0
failed=0
for spec in "${specs[@]}"; do
  name=$(basename "$spec" .json)
  output=$outputs/$name.out
  if [ -s "$output" ]; then
    cat "$output"
  else
    echo "case $name: FAIL (no output from run_case.sh)"
  fi
  if grep -qx "case $name: PASS" "$output" 2>/dev/null; then
    passed=$((passed + 1))
    known "$name" && echo "case $name passes but is listed as a known issue"
  elif known "$name"; then
    echo "case $name fails, listed as a known issue"
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
