# Case simulation shared by run_case.sh and run_soak.sh, sourced from the repository root

# Cases named casc_, or whose spec holds a cascade object, run on the cascade
# testbench: case_simulator <name> [spec.json]
case_simulator() {
  case $1 in
    casc_*) echo "${CASC_SIMULATOR:-build/tb_casc/Vtb_casc_top}" ;;
    *)
      if [ -f "${2:-}" ] && python3 -c 'import json, sys; sys.exit("cascade" not in json.load(open(sys.argv[1])))' "$2"; then
        echo "${CASC_SIMULATOR:-build/tb_casc/Vtb_casc_top}"
      else
        echo "${SIMULATOR:-build/tb/Vtb_top}"
      fi
      ;;
  esac
}

# Simulate a generated case and print its result line: simulate_case <name> <spec.json>
simulate_case() {
  local name=$1 json=$2 out=build/cases/$1 simulator seed result
  simulator=$(case_simulator "$name" "$json")
  if [ ! -x "$simulator" ]; then
    echo "case $name: FAIL ($simulator is not built)"
    return
  fi

  # The case seed drives the testbench and the random initial state, and Verilator
  # takes a zero seed as a request for a random one
  seed=$(python3 -c 'import json, sys; print(int(json.load(open(sys.argv[1])).get("seed", 1)) & 0x7fffffff)' "$json")
  [ "$seed" -ne 0 ] || seed=1

  # Coverage goes next to the case's files
  rm -f "$out/coverage.dat"
  "$simulator" +case="$out" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$out/coverage.dat" >"$out/sim.log" 2>&1
  result=$(grep -m1 "^case $name: " "$out/sim.log")
  echo "${result:-case $name: FAIL (no result line, see $out/sim.log)}"
}
