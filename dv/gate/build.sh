# Sourced by the gate scripts, which run from the repository root
source syn/filelist.sh

# Testbench build from OUT/gate.args. The C++ is compiled without optimization
# to shorten the build, because the cases run here are short. An elaboration
# $error, such as a wrapper's check of the build of its netlist, must stop the
# build, which -Wno-fatal alone would not do.
gate_build() {
  local out=$1 top=$2
  shift 2
  rm -f "$out/V$top"
  verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -Werror-USERERROR \
    -j 2 --build-jobs 2 --output-groups 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    -O1 -Mdir "$out" "$@" -f "$out/gate.args" --top-module "$top" > "$out/build.log" 2>&1 || {
    tail -30 "$out/build.log"
    echo "gate: build of $top failed"
    exit 1
  }
}
