#!/usr/bin/env bash
# pnr.sh CONFIG OUT_ROOT TOP...: layout of each TOP (jice_top, or one unit as MODULE or
# MODULE:INSTANCE, as syn/synth.sh takes it) of CONFIG on ASAP7 with the stock ORFS flow
# (synthesis, floorplan, placement, clock tree, routing, finish) and the settings of
# syn/config.mk, then the sign-off checks of syn/pnr_sta.tcl on the routed database with
# extracted parasitics. Each TOP runs in OUT_ROOT/TOP (MODULE.INSTANCE). Fails unless, for
# every TOP: the flow finishes, every net is routed, the router reports no DRC violation,
# setup, hold, recovery and removal slack are not negative at the slow (WC) and the fast (BC)
# corner, the flow's OpenROAD has recovery and removal checks on by default (so that its
# timing repair saw the reset release), every port has a delay, every register a clock and
# every endpoint a check, and every driver of a net with a load has extracted parasitics.
# With JICE_SIGNOFF_ONLY=1 (make pnr SIGNOFF=1) the flow is not run: the checks are run again
# on the layout that an earlier run left in OUT_ROOT/TOP. Needs $FLOW_HOME.
set -euo pipefail
cfg=${1:?usage: pnr.sh CONFIG OUT_ROOT TOP...}
root_out=${2:?usage: pnr.sh CONFIG OUT_ROOT TOP...}
shift 2
[[ $# -ge 1 ]] || { echo "pnr: FAIL: no top given" >&2; exit 1; }
root=$(pwd)
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || {
  echo "pnr: FAIL: FLOW_HOME does not name an ORFS flow" >&2
  exit 1
}
for t in yosys openroad; do
  command -v $t >/dev/null || { echo "pnr: FAIL: $t not found" >&2; exit 1; }
done

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    JICE_DESIGN_MK="$out/design.mk" WORK_HOME="$out" "$@"
}

# One layout; returns non-zero on any failed check.
layout() {
  local top=$1
  out=$root_out/${top/:/.}
  mkdir -p "$out"
  out=$(cd "$out" && pwd)
  local tag="pnr $top $cfg"
  fail() { echo "$tag: FAIL: $*" >&2; return 1; }
  local status=0
  if [[ ${JICE_SIGNOFF_ONLY:-0} == 1 ]]; then
    # Sign-off again of the layout in $out, as the flow left it (its design.mk included).
    [[ -s $out/design.mk && -s $out/flow.log ]] || fail "no layout in $out" || return 1
    echo "$tag: sign-off of the layout in $out"
  else
    JICE_DESIGN_ONLY=1 syn/synth.sh "$cfg" "$top" "$out" || fail "cannot write design.mk" ||
      return 1
    # Each run starts from nothing, so no result of an earlier run can stand in for this one.
    # (signoff/ is cleared by the sign-off step below, which both paths run.)
    rm -rf "$out/logs" "$out/objects" "$out/reports" "$out/results"
    echo "$tag: ORFS layout in $out (log: $out/flow.log)"
    (cd "$out" && TMPDIR=/tmp flow finish) > "$out/flow.log" 2>&1 || status=$?
    if [[ $status -ne 0 ]]; then
      tail -n 30 "$out/flow.log" >&2
      fail "flow exited with status $status" || return 1
    fi
  fi

  local res=$out/results/asap7/${top%%:*}/base
  local logs=$out/logs/asap7/${top%%:*}/base
  local f
  for f in 6_final.odb 6_final.sdc 6_final.spef; do
    [[ -s $res/$f ]] || fail "no $res/$f" || return 1
  done
  # Router DRC count as the detailed router's metrics give it.
  local drc
  drc=$(python3 -c 'import json,sys; print(json.load(open(sys.argv[1]))
    ["detailedroute__route__drc_errors"])' "$logs/5_2_route.json" 2>/dev/null) ||
    fail "no DRC count in $logs/5_2_route.json" || return 1

  # The sign-off runs in the flow's own OpenROAD, whose defaults the flow's steps had.
  local vars wc_libs bc_libs openroad
  vars=$(cd "$out" && flow -s print-WC_LIB_FILES print-BC_LIB_FILES print-OPENROAD_EXE)
  wc_libs=$(echo "$vars" | sed -n 's/^WC_LIB_FILES: //p')
  bc_libs=$(echo "$vars" | sed -n 's/^BC_LIB_FILES: //p')
  openroad=$(echo "$vars" | sed -n 's/^OPENROAD_EXE: //p')
  [[ -n $wc_libs && -n $bc_libs ]] || fail "cannot read the corner Liberty lists" || return 1
  [[ $wc_libs != "$bc_libs" ]] || fail "the two corners have the same Liberty list" || return 1
  [[ -x $openroad ]] || fail "the flow's OpenROAD ($openroad) not found" || return 1
  rm -rf "$out/signoff"
  mkdir -p "$out/signoff"
  status=0
  JICE_ODB=$res/6_final.odb JICE_SDC=$res/6_final.sdc JICE_SPEF=$res/6_final.spef \
    JICE_WC_LIBS=$wc_libs JICE_BC_LIBS=$bc_libs JICE_OUT=$out/signoff \
    "$openroad" -no_init -exit "$root/syn/pnr_sta.tcl" > "$out/signoff/sta.log" 2>&1 ||
    status=$?
  if [[ $status -ne 0 ]]; then
    tail -n 30 "$out/signoff/sta.log" >&2
    fail "OpenROAD sign-off exited with status $status" || return 1
  fi
  local sum=$out/signoff/summary.txt
  { [[ -s $sum ]] && grep -q '^complete 1$' "$sum"; } || fail "sign-off summary incomplete" ||
    return 1
  val() { sed -n "s/^$1 //p" "$sum"; }
  echo "$tag: cells $(val cells), macros $(val macros), area $(val area) um^2," \
    "utilization $(val utilization)%; router DRC violations $drc; routed $(val routed)"
  echo "$tag: setup WC WNS $(val setup_wns_wc) ps TNS $(val setup_tns_wc) ps;" \
    "setup BC WNS $(val setup_wns_bc) ps TNS $(val setup_tns_bc) ps"
  echo "$tag: hold WC WNS $(val hold_wns_wc) ps TNS $(val hold_tns_wc) ps;" \
    "hold BC WNS $(val hold_wns_bc) ps TNS $(val hold_tns_bc) ps"
  local c
  for c in wc bc; do
    echo "$tag: ${c^^} hold at the ports: from an input $(val hold_in_wns_$c) ps" \
      "($(val hold_in_path_$c)), to an output $(val hold_out_wns_$c) ps ($(val hold_out_path_$c))"
    echo "$tag: ${c^^} recovery $(val recovery_wns_$c) ps ($(val recovery_path_$c));" \
      "removal $(val removal_wns_$c) ps ($(val removal_path_$c))"
  done
  echo "$tag: drivers without extracted parasitics on a net with a load:" \
    "$(val unannotated_loaded); partially annotated: $(val partially_unannotated)"
  echo "$tag: reports: $out/signoff/signoff.rpt, $out/reports/asap7/${top%%:*}/base"
  local bad=0 k v
  [[ $(val routed) == 1 ]] || { echo "$tag: FAIL: unrouted nets" >&2; bad=1; }
  [[ $drc == 0 ]] || { echo "$tag: FAIL: $drc router DRC violations" >&2; bad=1; }
  for k in no_input_delay no_output_delay unclocked loops multiple_clock unconstrained \
    generated_clock; do
    [[ $(val $k) == 0 ]] || { echo "$tag: FAIL: check_setup $k $(val $k)" >&2; bad=1; }
  done
  for k in unannotated_loaded partially_unannotated; do
    [[ $(val $k) == 0 ]] || { echo "$tag: FAIL: parasitics $k $(val $k)" >&2; bad=1; }
  done
  for k in cells macros area utilization; do
    [[ -n $(val $k) ]] || { echo "$tag: FAIL: no $k" >&2; bad=1; }
  done
  [[ $(val recovery_removal_default) == 1 ]] || {
    echo "$tag: FAIL: recovery and removal checks are off by default in the flow's OpenROAD:" \
      "its timing repair did not see the reset release" >&2
    bad=1
  }
  for k in setup_wns_wc setup_wns_bc hold_wns_wc hold_wns_bc hold_in_wns_wc hold_in_wns_bc \
    hold_out_wns_wc hold_out_wns_bc recovery_wns_wc recovery_wns_bc removal_wns_wc \
    removal_wns_bc; do
    v=$(val $k)
    [[ -n $v ]] || { echo "$tag: FAIL: no $k" >&2; bad=1; continue; }
    if awk -v s="$v" 'BEGIN { exit !(s < 0) }'; then
      echo "$tag: FAIL: negative slack $k $v ps" >&2
      bad=1
    fi
  done
  [[ $bad -eq 0 ]] || return 1
  echo "$tag: PASS"
}

failed=()
for top in "$@"; do
  layout "$top" || failed+=("$top")
done
if [[ ${#failed[@]} -ne 0 ]]; then
  echo "pnr $cfg: FAIL: ${failed[*]}" >&2
  exit 1
fi
echo "pnr $cfg: PASS ($*)"
