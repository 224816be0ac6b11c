#!/usr/bin/env bash
# Run mutant rows on copies of the RTL: run.sh [ID...], by default the units of ci_units.txt
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
table=dv/mutants/mutants.tsv
work=${MUTANT_DIR:-$root/build/mutants}

run_one() {
  local id=$1 unit file line kind old new test copy log status options
  IFS=$'\t' read -r id unit file line kind old new test _ < <(grep -P "^$id\t" "$table")

  # Proved equivalent rows
  if grep -qP "^$id\t" dv/mutants/equivalent.tsv; then
    echo "$id: equivalent ($unit): $(grep -P "^$id\t" dv/mutants/equivalent.tsv | cut -f2)"
    return
  fi
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  # Untracked sources are copied too, so that a new unit can be run before it is committed
  git ls-files -z --cached --others --exclude-standard | xargs -0 cp --parents -t "$copy"
  if ! python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new"; then
    echo "$id: ERROR line gone ($unit)"
    return
  fi
  log=$copy/run.log

  # A top-level case builds its testbench from scratch, and its coverage is never
  # read, so the build leaves it out and compiles without optimization for a
  # short run. A unit bench keeps the flags of make test and takes the objects of
  # every unchanged file from the compiler cache.
  case $test in
    top-* | trk-mutant-cases) options=(COVERAGE= TB_OPT=-O0) ;;
    *) options=() ;;
  esac
  timeout 3600 make -C "$copy" BUILD=build "${options[@]}" "$test" > "$log" 2>&1
  status=$?
  rm -rf "$copy"/build/{unit_*,tb,tb_casc,trk_unit_*,trk_mutant_*}

  # A failure report, a fired cycle watchdog or a failed proof kills. A build error,
  # a wall-clock time-out or an undecided proof is no kill but an error.
  if [ $status -eq 124 ]; then
    echo "$id: ERROR wall-clock time-out ($unit, $test)"
  elif grep -qs '(build)' "$copy"/build/results/*.log; then
    echo "$id: ERROR build failed ($unit, $test)"
  elif grep -qsE '^formal: (.* not found|no proof named .*)$' "$copy"/build/results/formal_*.log; then
    echo "$id: ERROR proof not run ($unit, $test)"
  elif grep -qsE '^[a-z_]+ FAIL [0-9]+s$' "$copy"/build/results/formal_*.log; then
    echo "$id: killed ($unit, $test)"
  elif grep -qsE '^[a-z_]+ (UNKNOWN|ERROR|TIMEOUT) ' "$copy"/build/results/formal_*.log; then
    echo "$id: ERROR proof undecided or in error ($unit, $test)"
  elif grep -qsE '[1-9][0-9]* failed|: FAIL|watchdog|Assertion failed|%Error|%Fatal' "$copy"/build/results/*.log; then
    echo "$id: killed ($unit, $test)"
  elif ! ls "$copy"/build/results/*.log > /dev/null 2>&1; then
    echo "$id: ERROR no result ($unit, $test)"
  elif grep -qP "^$id\t" dv/mutants/waived.tsv 2>/dev/null; then
    echo "$id: waived ($unit): $(grep -P "^$id\t" dv/mutants/waived.tsv | cut -f2)"
  else
    echo "$id: SURVIVED ($unit, $test): $old -> $new"
  fi
}

if [ "${1:-}" = --one ]; then
  run_one "$2"
  exit 0
fi

# Start order, longest runs first
rank() {
  awk -F'\t' 'NR == FNR { ci[$1] = 1; next }
    /^M/ && ci[$2] {
      rank = 4
      if ($8 ~ /^top-/) rank = 0
      else if ($8 == "unit-tree") rank = 1
      else if ($8 ~ /^unit-(sort|xform|play)$/) rank = 2
      else if ($8 ~ /^unit-/) rank = 3
      print rank "\t" $1
    }' dv/mutants/ci_units.txt "$table" | sort -k1,1n -s | cut -f2
}

# Dry run for make -n
if [ "${1:-}" = --list ]; then
  for id in $(rank); do
    IFS=$'\t' read -r id unit file line _ old _ test _ < <(grep -P "^$id\t" "$table")
    status=run
    grep -qP "^$id\t" dv/mutants/equivalent.tsv && status="proved equivalent, not run"
    text=$(sed -n "${line}p" "$file" 2> /dev/null | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
    [ "$text" = "$old" ] || status="$status, old text not on its line"
    echo "$id: $unit, $file:$line, $test, $status"
  done
  exit 0
fi

# Share the main compiler cache because most of a mutant's C++ matches the main build
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
mkdir -p "$work"
if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(rank)
fi

# Every track case row compiles the same objects except one or two, so an unmutated
# build fills the compiler cache for them before the rows start.
if printf '%s\n' "${ids[@]}" | grep -qxFf <(awk -F'\t' '$8 == "trk-mutant-cases" { print $1 }' "$table"); then
  make -C "$root" --no-print-directory BUILD="$work/base" COVERAGE= TB_OPT=-O0 trk-mutant-build \
    || echo "mutants: unmutated track testbench not built, see $work/base/trk_mutant_tb/build.log"
fi

results=$(printf '%s\n' "${ids[@]}" | xargs -P "${MUTANT_JOBS:-${JOBS:-$(nproc)}}" -n 1 "$0" --one | sort)
printf '%s\n' "$results"

killed=$(grep -c ': killed' <<< "$results")
waived=$(grep -cE ': (waived|equivalent)' <<< "$results")
bad=$(grep -cE ': (SURVIVED|ERROR)' <<< "$results")
echo "mutants: $killed killed, $waived waived or proved equivalent, $bad survived or in error"
echo "mutants: $killed passed, $bad failed"
[ "$bad" -eq 0 ]
