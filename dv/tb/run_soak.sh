#!/usr/bin/env bash
# Random soak on both testbenches: run_soak.sh <seed>... (JOBS in parallel)
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
. dv/tb/simulate.sh
out=build/soak
mkdir -p "$out/cases" "$out/logs"

# One result line per seed
one_seed() {
  local seed=$1 name top=standalone log json crossings redraws result status start=$SECONDS
  name=$(cd dv/model && python3 -c 'import sys, gen_soak; print(gen_soak.case_name(int(sys.argv[1])))' "$seed")
  case $name in
    casc_*) top=cascade ;;
  esac
  log=$out/logs/$name.log
  json=$out/cases/$name.json
  rm -f "$json"
  if ! python3 dv/model/gen_soak.py "$seed" "$out/cases" "build/cases/$name" >"$log" 2>&1; then
    echo "seed $seed: $top, 0 crossings, 0 redraws, $((SECONDS - start)) s, FAIL (no case drawn, see $log)"
    return
  fi
  redraws=$(sed -n 's/.* slots, \([0-9]*\) redraws$/\1/p' "$log")
  crossings=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["slots"])' "$json")

  # Simulate the case the generator wrote
  result=$(simulate_case "$name" "$json")
  echo "$result" >>"$log"
  status=${result#case $name: }
  if [ "$status" != PASS ] && grep -qx "$name" dv/tests/known_issues.txt; then
    status="FAIL, listed as a known issue"
  fi
  echo "seed $seed: $top, $crossings crossings, ${redraws:-0} redraws, $((SECONDS - start)) s, $status"
}
export -f one_seed case_simulator simulate_case
export out

[ $# -gt 0 ] || { echo "usage: run_soak.sh <seed>..."; exit 2; }

# Commit and stale simulators
commit=$(git rev-parse --short HEAD)
[ -z "$(git status --porcelain --untracked-files=no)" ] || commit="$commit with uncommitted changes"
changed=$(git log -1 --format=%ct -- rtl dv/tb dv/macros)
for simulator in "${SIMULATOR:-build/tb/Vtb_top}" "${CASC_SIMULATOR:-build/tb_casc/Vtb_casc_top}"; do
  if [ -x "$simulator" ] && [ "$(stat -c %Y "$simulator")" -lt "$changed" ]; then
    echo "soak: $simulator is older than the last commit to rtl/ or dv/tb/"
  fi
done

# Seeds in parallel, then the summary
started=$SECONDS
printf '%s\n' "$@" | xargs -P "${JOBS:-4}" -I{} bash -c 'one_seed {}' | tee "$out/results.txt"
elapsed=$((SECONDS - started))
results=$(sort -t' ' -k2,2n "$out/results.txt")
echo "$results" >"$out/results.txt"

seeds="$*"
if [ "$#" -gt 2 ] && [ "$(seq "$1" "$(($1 + $# - 1))" | xargs)" = "$seeds" ]; then
  seeds="$1 to $(($1 + $# - 1))"
fi
echo "soak: commit $commit, seeds $seeds, $((elapsed / 60)) min $((elapsed % 60)) s at JOBS=${JOBS:-4}"
for top in standalone cascade; do
  awk -v top="$top" '
    $3 == top "," {
      seeds++
      if ($0 ~ /, PASS$/) passed++
      else if ($0 ~ /listed as a known issue$/) known++
      else failed++
    }
    END {
      printf "soak: %s, %d seed%s, %d passed, %d failed", top, seeds, seeds == 1 ? "" : "s", passed, failed
      if (known) printf ", %d failing as known issues", known
      printf "\n"
    }' <<<"$results"
done
awk '
  / (no case drawn|is not built)/ { next }
  { crossings += $4; redraws += $6; simulated++ }
  END { printf "soak: %d crossings simulated in %d seed%s, %d redraws\n", crossings, simulated, simulated == 1 ? "" : "s", redraws }
' <<<"$results"
awk 'NR == 1 || $8 > longest { longest = $8; seed = $2; top = $3 }
  END { if (seed) printf "soak: longest seed %s %s %d s\n", seed, top, longest }' <<<"$results"

# Rerun hints for failed seeds
while read -r line; do
  [ -n "$line" ] || continue
  seed=$(cut -d' ' -f2 <<<"$line")
  seed=${seed%:}
  name=$(cd dv/model && python3 -c 'import sys, gen_soak; print(gen_soak.case_name(int(sys.argv[1])))' "$seed")
  if [ -f "$out/cases/$name.json" ]; then
    echo "soak: seed $seed failed (log build/cases/$name/sim.log), rerun as a case with dv/tb/run_case.sh $out/cases/$name.json"
  else
    echo "soak: seed $seed drew no case, see $out/logs/$name.log"
  fi
done < <(grep -v -e ', PASS$' -e 'listed as a known issue$' <<<"$results")

# A seed without a result line counts as failed
passed=$(grep -c ', PASS$' <<<"$results")
known=$(grep -c 'listed as a known issue$' <<<"$results")
echo "soak: $passed passed, $(($# - passed - known)) failed"
[ $((passed + known)) -eq $# ]
