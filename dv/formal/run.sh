#!/usr/bin/env bash
# Run the SymbiYosys proofs, two at a time, and fail unless all pass
set -uo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=${TMPDIR:-/tmp}
out=build/formal
mkdir -p "$out"
rm -f "$out"/*.status

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2; do
  command -v "$tool" > /dev/null || { echo "formal: $tool not found"; echo "formal: 0 passed, 1 failed"; exit 1; }
done

# Proof name, .sby file and task, the longest first
proofs=(
  "lat_bmc lat bmc"
  "secded_item secded item"
  "secded_pair secded pair"
  "model_standalone model standalone"
  "model_cascade model cascade"
  "regs_standalone regs standalone"
  "regs_cascade regs cascade"
  "align align -"
  "spy spy -"
  "ebuf ebuf -"
  "lat lat prove"
  "lat_cover lat cover"
)

# Every proof, or those whose names start with one of the arguments
# (lat runs all three lat tasks)
if [ $# -gt 0 ]; then
  picked=()
  for name in "$@"; do
    before=${#picked[@]}
    for entry in "${proofs[@]}"; do
      case ${entry%% *} in
        "$name" | "$name"_*) picked+=("$entry") ;;
      esac
    done
    if [ ${#picked[@]} -eq "$before" ]; then
      echo "formal: no proof named $name"
      echo "formal: 0 passed, 1 failed"
      exit 1
    fi
  done
  proofs=("${picked[@]}")
fi

run_one() {
  local name=$1 file=$2 task=$3 start status
  start=$(date +%s)
  if [ "$task" = "-" ]; then task=""; fi
  timeout 900 sby -f "dv/formal/$file.sby" -d "$out/$name" $task > "$out/$name.log" 2>&1
  status=$(awk '/ DONE \(/ { sub(/.*DONE \(/, ""); sub(/,.*/, ""); print }' "$out/$name.log" | tail -1)
  echo "$name ${status:-ERROR} $(($(date +%s) - start))s" > "$out/$name.status"
}
export -f run_one
export out

printf '%s\n' "${proofs[@]}" | xargs -P 2 -L 1 bash -c 'run_one $0 $1 $2'

passed=0
failed=0
for entry in "${proofs[@]}"; do
  name=${entry%% *}
  line=$(cat "$out/$name.status" 2>/dev/null || echo "$name ERROR 0s")
  echo "$line"
  if [ "$(echo "$line" | cut -d' ' -f2)" = "PASS" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
