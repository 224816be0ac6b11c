#!/usr/bin/env bash
# First top-level case that kills each mutant row: top.sh ID...
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
table=dv/mutants/mutants.tsv
work=$root/build/mutants_top
cases=$root/build/cases
jobs=${JOBS:-2}
mkdir -p "$work"

# One compiler cache, with the base folder set so a copy's objects hit the unmutated build's entries
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
export CCACHE_NOHASHDIR=1
objcache=$(command -v ccache)

# Compile at -O1 instead of the Makefile's -Os to shorten the build, with one object per generated file
flags="--main --exe --timing --assert --x-assign unique --x-initial unique -Wno-fatal -j $jobs -O1 --output-groups 0"
sources() {
  if [ "$1" = casc ]; then
    echo "-f rtl/ashl_bdt_cascade_top.f -f rtl/ashl_bdt_cascade_sva.f dv/macros/fakeram7_128x64.sv dv/macros/fakeram_256x64.sv -f dv/tb/tb_casc.f --top-module tb_casc_top"
  else
    echo "-f rtl/ashl_bdt_top.f -f rtl/ashl_bdt_sva.f dv/macros/fakeram7_128x64.sv dv/macros/fakeram_256x64.sv -f dv/tb/tb.f --top-module tb_top"
  fi
}

# Incremental build against the unmutated objects. Verilator rewrites every
# output, so we restore the time stamp of each file that did not change. The
# object folder has the same place in every tree because its path is written
# into the makefile.
build() {
  local tree=$1 tb=$2 out=$1/build/mutants_top/obj_$2 base=$work/obj_$2 file
  [ "$tree" = "$root" ] || { mkdir -p "$out" && cp -a "$base/." "$out/"; }
  (cd "$tree" && verilator $flags -Mdir "build/mutants_top/obj_$tb" $(sources "$tb")) || return 1
  if [ "$tree" != "$root" ]; then
    for file in "$out"/*; do
      [ -f "$base/${file##*/}" ] && cmp -s "$file" "$base/${file##*/}" && touch -r "$base/${file##*/}" "$file"
    done
  fi
  make -C "$out" -f "V$(top_of "$tb").mk" -j "$jobs" OPT_FAST=-O1 OBJCACHE="$objcache" > "$out/make.log" 2>&1
}

top_of() {
  if [ "$1" = casc ]; then echo tb_casc_top; else echo tb_top; fi
}

# Cases in the order of dv/mutants/top_order.txt, with those aimed at the row's unit first
order() {
  local first
  case $2 in
    mon) first='^(spy|rate|pb)_' ;;
    regs | model) first='^(swap|model_errors|model_narrow_readback|arm_mid_load|irq_sources)' ;;
    rx) first='^(lane_faults|markers|skew_max)' ;;
    *) first='^smoke$' ;;
  esac
  grep -v '^#' dv/mutants/top_order.txt | awk -v casc="$1" '($1 ~ /(^|_)casc_/) == (casc == "casc") { print $1 }' \
    | awk -v first="$first" '$1 ~ first { print; next } { rest[++n] = $1 } END { for (i = 1; i <= n; i++) print rest[i] }'
}

generated() {
  [ -f "$cases/$1/expect.txt" ] || [ -f "$cases/$1/casc.txt" ]
}

run_case() {
  local simulator=$1 name=$2 copy=$3 id=$4 seed started
  started=$(date +%s)
  seed=$(python3 -c 'import json, sys; print(int(json.load(open(sys.argv[1])).get("seed", 1)) & 0x7fffffff or 1)' "dv/tests/cases/$name.json")
  timeout "${CASE_TIMEOUT:-1200}" "$simulator" +case="$cases/$name" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$copy/$name.log" 2>&1
  echo $? > "$copy/$name.status"
  echo "$id $name $(($(date +%s) - started)) s, status $(cat "$copy/$name.status")" >> "$work/times.txt"
}

run_one() {
  local id=$1 unit file line kind old new test top copy tb simulator name status started batch
  IFS=$'\t' read -r id unit file line kind old new test top < <(grep -P "^$id\t" "$table")
  if grep -qP "^$id\t" dv/mutants/equivalent.tsv; then
    echo "$id equivalent"
    return
  fi
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new" || { echo "$id error-line-gone"; return; }

  # Cascade-only score parts
  tb=tb
  case $file in
    rtl/score/ashl_score_part.sv | rtl/score/ashl_score_align.sv | rtl/score/ashl_score_casc.sv) tb=casc ;;
  esac
  simulator=$copy/build/mutants_top/obj_$tb/V$(top_of $tb)
  started=$(date +%s)
  build "$copy" "$tb" > "$copy/build.log" 2>&1 || { echo "$id error-build"; return; }
  echo "$id build $(($(date +%s) - started)) s, $(grep -c ' -c ' "$copy/build/mutants_top/obj_$tb/make.log") files compiled" >> "$work/times.txt"

  # Cases in batches of JOBS, the first failure in case order being the kill
  set -- $(order $tb "$unit")
  for name in "$@"; do
    generated "$name" || { echo "$id error-case-$name-not-generated"; return; }
  done
  while [ $# -gt 0 ]; do
    batch=("${@:1:$jobs}")
    shift ${#batch[@]}
    for name in "${batch[@]}"; do
      run_case "$simulator" "$name" "$copy" "$id" &
    done
    wait
    for name in "${batch[@]}"; do
      status=$(cat "$copy/$name.status")
      # A wall-clock time-out is no kill, so the next case is tried
      [ "$status" -eq 124 ] && continue
      if ! grep -q "^case $name: PASS$" "$copy/$name.log"; then
        echo "$id $name"
        rm -rf "$copy/build"
        return
      fi
    done
  done
  echo "$id none"
  rm -rf "$copy/build"
}

if [ "${1:-}" = --one ]; then
  run_one "$2"
  exit 0
fi
# Missing cases and unmutated builds
for name in $(grep -v '^#' dv/mutants/top_order.txt); do
  generated "$name" && continue
  mkdir -p "$cases/$name"
  python3 dv/model/gen_case.py "dv/tests/cases/$name.json" "$cases/$name" > "$cases/$name/gen.log" 2>&1 \
    || { echo "case $name not generated, see $cases/$name/gen.log"; exit 1; }
done
casc_rows=$(for id in "$@"; do grep -P "^$id\t" "$table"; done | cut -f3 | grep -cE 'rtl/score/ashl_score_(part|align|casc)\.sv')
for tb in tb casc; do
  [ $tb = casc ] && [ "$casc_rows" -eq 0 ] && continue
  [ -x "$work/obj_$tb/V$(top_of $tb)" ] && continue
  build "$root" $tb || { echo "unmutated $tb build failed"; exit 1; }
done
printf '%s\n' "$@" | xargs -P "${MUTANT_JOBS:-2}" -n 1 "$0" --one | tee -a "$work/results.txt"

# Top column
awk -F'\t' -v OFS='\t' 'NR == FNR { split($0, result, " "); top[result[1]] = result[2]; next }
  /^M/ && ($1 in top) { $9 = top[$1] } { print }' "$work/results.txt" "$table" > "$table.new" && mv "$table.new" "$table"
