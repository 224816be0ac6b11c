#!/usr/bin/env bash
# Gate-level checks of the unit netlists of make synth-units
set -uo pipefail
cd "$(dirname "$0")/../.."
netlists=${NETLISTS:-build}
macros="dv/macros/fakeram7_128x64.sv dv/macros/fakeram_256x64.sv"

# Engines of the tree bench, and unit groups swapped into the top and into the
# cascade pair, each empty for none. The cascade case is the shortest pair case,
# whose sums saturate only when the partner's are added.
tree_engines=${TREE_ENGINES-6}
smoke=${SMOKE-dec dec+lat+model+regs bcast}
casc_smoke=${CASC_SMOKE-score_casc}
casc_case=${CASC_CASE:-casc_saturation}

# Units of the reset check, each with its shell, resets and control outputs. A name
# ending in _casc is the cascade build of the unit, with the resets and outputs of the unit.
units=${UNITS-dec lat regs model score tree_engine mon rx xform sort feat bcast score_casc model_casc regs_casc mon_casc}
declare -A shell=(
  [dec]=ashl_dec_syn
  [lat]=ashl_lat_syn
  [regs]=ashl_regs_syn
  [model]=ashl_model_syn
  [score]=ashl_score_syn
  [tree_engine]=ashl_tree_engine
  [mon]=ashl_mon_syn
  [rx]=ashl_rx_syn
  [xform]=ashl_xform_syn
  [sort]=ashl_sort_syn
  [feat]=ashl_feat_syn
  [bcast]=ashl_bcast_syn
  [score_casc]=ashl_score_casc_syn
  [model_casc]=ashl_model_syn
  [regs_casc]=ashl_regs_syn
  [mon_casc]=ashl_mon_syn
)
declare -A variant=([model_casc]=casc [regs_casc]=casc [mon_casc]=casc)
declare -A reset=(
  [dec]="rst_ni dp_rst_ni"
  [lat]="dp_rst_ni"
  [regs]="rst_ni"
  [model]="rst_ni"
  [score]="rst_ni dp_rst_ni"
  [tree_engine]="rst_ni dp_rst_ni"
  [mon]="rst_ni dp_rst_ni"
  [rx]="dp_rst_ni"
  [xform]="rst_ni dp_rst_ni"
  [sort]="rst_ni dp_rst_ni"
  [feat]="rst_ni dp_rst_ni"
  [bcast]="dp_rst_ni"
)
declare -A soft=(
  [model]="csr.soft_reset"
)
declare -A control=(
  [dec]="csr.menu_pending dec.valid"
  [lat]="dec_valid_o mon_valid_o mon_sop_o releases.valid csr.link_flagged csr.model_sbe csr.model_dbe csr.missing csr.xform_flagged csr.cascade_error"
  [regs]="axi.awready axi.wready axi.bvalid axi.arready axi.rvalid csr.cfg csr.menu_commit csr.soft_reset model_request.req model_request.we reg_request.req reg_request.we dp_rst_no irq_o"
  [model]="model_request.ack model_request.err model_request.swap_armed model_request.swap_draining model_request.swap_done model_request.shadow_write_refused model_request.swap_cancelled bank.tag bank.active load.wr_valid load.rd_valid"
  [score]="score.valid casc_out_valid_o"
  [tree_engine]="sum_valid_o sum_sbe_o sum_dbe_o"
  [mon]="req.ack req.err csr.rate_done csr.spy_frozen csr.pb_done link_valid_o link_sof_o"
  [rx]="events.lane_crc events.lane_length events.lane_timing events.lane_xid events.marker_error events.lock_lost events.seq_locked_event events.seq_locked events.lane_locked bank.seq_locked bank.slot_start seq.t0 seq.locked seq.slot_start beats.valid beats.sof beats.eof"
  [xform]="xform_out.valid"
  [sort]="sorted.valid"
  [feat]="feat.valid"
  [bcast]="feature_file.valid feature_file.beat feature_file.copy feature_file.wr"
)
status=0

# Netlist of a unit renamed for simulation, once a run
declare -A prepared=()
prepare() {
  local unit=$1 base=${1%_casc} kind=${variant[$1]:-unit}
  [ -n "${prepared[$unit]:-}" ] && return 0
  dv/gate/prep.sh "ashl_$base" \
    "$netlists/syn_${shell[$unit]}_$kind/results/asap7/${shell[$unit]}/$kind/1_2_yosys.v" \
    "build/gate/$unit" "ashl_${base}_netlist" || return 1
  prepared[$unit]=1
}

prepare_group() {
  local unit
  for unit in ${1//+/ }; do
    prepare "$unit" || return 1
  done
}

# Reset from X, every unit
for unit in $units; do
  base=${unit%_casc}
  if ! prepare "$unit"; then
    echo "gate $unit reset: FAIL (netlist not prepared)"
    status=1
    continue
  fi
  soft_args=()
  [ -n "${soft[$base]:-}" ] && soft_args=(--soft ${soft[$base]})
  if dv/gate/xcheck.py "build/gate/$unit/cells.v" "ashl_${base}_netlist" "build/gate/$unit/xcheck" \
    --reset ${reset[$base]} "${soft_args[@]}" --control ${control[$base]} --extra $macros; then
    echo "gate $unit reset: PASS"
  else
    echo "gate $unit reset: FAIL"
    status=1
  fi
done

# Tree unit bench with the engine netlist, prepared again so that it never runs a stale one.
# Without its internal net names the build with six engines takes 3.3 GB instead of over 5 GB.
if [ -n "$tree_engines" ]; then
  netlist=$netlists/syn_ashl_tree_engine_unit/results/asap7/ashl_tree_engine/unit/1_2_yosys.v
  rm -f build/gate/tree_engine/flat.v
  if ! PURGE=1 dv/gate/prep.sh ashl_tree_engine "$netlist" build/gate/tree_engine ashl_tree_engine_netlist; then
    echo "gate tree bench: FAIL (netlist not prepared)"
    status=1
  elif dv/gate/unit_tree.sh build/gate/unit_tree "$tree_engines"; then
    echo "gate tree bench: PASS"
  else
    echo "gate tree bench: FAIL"
    status=1
  fi
fi

# Smoke case with each group of netlists in the top, one build at a time
for group in $smoke; do
  out=build/gate/tb_${group//+/_}
  if ! prepare_group "$group"; then
    echo "gate $group smoke: FAIL (netlist not prepared)"
    status=1
    continue
  fi
  if dv/gate/tb_build.sh "$out" ${group//+/ } &&
    SIMULATOR=$out/Vtb_top dv/tb/run_case.sh smoke; then
    echo "gate $group smoke: PASS"
  else
    echo "gate $group smoke: FAIL"
    status=1
  fi
  cp build/cases/smoke/sim.log "$out/smoke.log" 2>/dev/null
done

# The same in the cascade testbench, with a short cascade case
for group in $casc_smoke; do
  out=build/gate/tb_casc_${group//+/_}
  if ! prepare_group "$group"; then
    echo "gate $group $casc_case: FAIL (netlist not prepared)"
    status=1
    continue
  fi
  if TB=casc dv/gate/tb_build.sh "$out" ${group//+/ } &&
    CASC_SIMULATOR=$out/Vtb_casc_top dv/tb/run_case.sh "$casc_case"; then
    echo "gate $group $casc_case: PASS"
  else
    echo "gate $group $casc_case: FAIL"
    status=1
  fi
  cp "build/cases/$casc_case/sim.log" "$out/$casc_case.log" 2>/dev/null
done

exit $status
