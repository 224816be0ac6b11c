#!/usr/bin/env bash
# Place and route one piece with the stock ASAP7 flow, then tabulate its sign-off figures
set -euo pipefail

# A variable set on the command line of our make (TOP=...) would reach the
# flow make through MAKEFLAGS and override the piece being built, so we drop them.
unset MAKEFLAGS MAKEOVERRIDES MFLAGS
top=${1:?usage: syn/pnr.sh TOP FILELIST [TARGET]}
filelist=${2:?usage: syn/pnr.sh TOP FILELIST [TARGET]}
target=${3:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/pnr_$top
rm -rf "$work"
mkdir -p "$work"
cd "$root"
source syn/filelist.sh

files=$(list_files "$filelist" | sed "s|^|$root/|" | tr '\n' ' ')
export TOP=$top SYN_FILES="$files" SYN_DIR=$root/syn TMPDIR=/tmp
export WORK_HOME=$work FLOW_VARIANT=pnr NUM_CORES=${NUM_CORES:-2}

echo "pnr: $top started $(date +%H:%M), core utilization ${CORE_UTILIZATION:-40}"
make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" "$target" > "$work/flow.log" 2>&1 || {
  tail -30 "$work/flow.log"
  echo "pnr: flow for $top stopped before $target"
  exit 1
}
echo "pnr: $top reached $target at $(date +%H:%M)"
[ "$target" = finish ] || exit 0
"$root/syn/pnr_report.sh" "$top"
