#!/usr/bin/env bash
# gls.sh CONFIG OUT_DIR JOBS TEST: netlist checks of the synthesized jice_top of CONFIG.
# 1. syn/synth.sh synthesizes jice_top (OUT_DIR/synth); the netlist's top module is renamed
#    jice_top_netlist (OUT_DIR/jice_top_netlist.v), behind the shell dv/gls/jice_top.sv.
# 2. Icarus: dv/gls/tb_gls_reset.sv from an all-X start; every control output known in reset
#    and after release.
# 3. Verilator: the top-level bench dv/tb/top.f with the netlist in place of rtl/jice.f runs
#    the suite's TEST (its seed and plusargs from dv/tests/suite.txt), pass criteria of the
#    test runner.
# Cell models: the platform's *RVT*.v and empty.v in $FLOW_HOME/platforms/asap7/verilog/stdcell,
# read where they are. Any step that cannot run fails the whole check; the exit status is 0
# only when both simulations pass.
set -euo pipefail
cfg=${1:?usage: gls.sh CONFIG OUT_DIR JOBS TEST}
out=${2:?usage: gls.sh CONFIG OUT_DIR JOBS TEST}
jobs=${3:?usage: gls.sh CONFIG OUT_DIR JOBS TEST}
test=${4:?usage: gls.sh CONFIG OUT_DIR JOBS TEST}
tag="gls $cfg"
die() { echo "$tag: FAIL: $*" >&2; exit 1; }
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || die "FLOW_HOME does not name an ORFS flow"
for t in iverilog vvp verilator; do command -v $t >/dev/null || die "$t not found"; done
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/*RVT*.v)
[[ -f ${models[0]} && -f $cells/empty.v ]] || die "no ASAP7 cell models in $cells"
models+=("$cells/empty.v")
# Simulation models of the RAM macros that the netlist may instantiate.
rams=(rtl/common/asap7/jice_asap7_*_model.sv rtl/common/asap7/fake*.sv)
[[ -f ${rams[0]} ]] || die "no RAM macro models in rtl/common/asap7"
mkdir -p "$out"
out=$(cd "$out" && pwd)

# The suite's line of TEST: <name> <bench> <configs> <seed> <plusargs...>
line=$(awk -v t="$test" '$1 == t && $2 == "top" { print; exit }' dv/tests/suite.txt)
[[ -n $line ]] || die "no test $test of bench top in dv/tests/suite.txt"
read -r _ _ tcfgs seed plusargs <<< "$line"
[[ $tcfgs == both || ,$tcfgs, == *,$cfg,* ]] || die "$test does not run in $cfg"

# 1. Netlist.
status=0
syn/synth.sh "$cfg" jice_top "$out/synth" || status=$?
case $status in
  0) timing="setup met at the slow corner" ;;
  2) timing="setup NOT met at the slow corner (the netlist is still simulated)" ;;
  *) die "synthesis failed" ;;
esac
netlist=$out/synth/results/asap7/jice_top/base/1_2_yosys.v
[[ -s $netlist ]] || die "no netlist $netlist"
sed -E 's/^module jice_top\(/module jice_top_netlist(/' "$netlist" > "$out/jice_top_netlist.v"
n=$(grep -c '^module jice_top_netlist(' "$out/jice_top_netlist.v" || true)
[[ $n == 1 ]] || die "netlist top module jice_top not found once in $netlist"
grep -q '^module jice_top(' "$out/jice_top_netlist.v" && die "netlist defines jice_top twice"

# 2. Reset from X in Icarus. SYNTHESIS removes the concurrent assertions of the RAM models,
# which Icarus does not run; the bench checks the outputs itself.
mkdir -p "$out/icarus"
pflags=()
for g in $(scripts/cfg_params.sh "cfg/$cfg.cfg" gflag); do
  pflags+=("-Ptb_gls_reset.${g#-G}")
done
design=$(sed -e 's#//.*##' -e '/^ *$/d' -e '/^+incdir+/d' dv/gls/gls_design.f)
echo "$tag: Icarus reset check (log: $out/icarus/reset.log)"
iverilog -g2012 -DSYNTHESIS -I rtl/common -s tb_gls_reset "${pflags[@]}" \
  -o "$out/icarus/reset.vvp" $design "${rams[@]}" "$out/jice_top_netlist.v" "${models[@]}" \
  dv/gls/tb_gls_reset.sv > "$out/icarus/build.log" 2>&1 ||
  { tail -n 20 "$out/icarus/build.log" >&2; die "Icarus build failed"; }
status=0
timeout 3600 vvp -n "$out/icarus/reset.vvp" > "$out/icarus/reset.log" 2>&1 || status=$?
reset_status=$status
reset_ok=0
if [[ $reset_status -eq 0 ]] && grep -q '^TEST PASSED' "$out/icarus/reset.log" &&
  ! grep -qE 'TEST FAILED|^ERROR' "$out/icarus/reset.log"; then
  reset_ok=1
fi
{ grep -E '^(info|ERROR|TEST)' "$out/icarus/reset.log" || true; } | head -n 30 |
  sed "s/^/$tag: reset: /"

# 3. The top-level test on the netlist in Verilator.
mkdir -p "$out/verilator"
n=$(grep -c '^-f rtl/jice.f$' dv/tb/top.f || true)
[[ $n == 1 ]] || die "dv/tb/top.f does not list rtl/jice.f once"
sed 's#^-f rtl/jice.f$#-f dv/gls/gls_design.f#' dv/tb/top.f > "$out/verilator/gls_top.f"
echo "$tag: Verilator build of the top bench on the netlist (log: $out/verilator/build.log)"
cmd=(verilator --binary --timing --assert --timescale 1ns/1ps --x-initial unique
  --x-assign unique -j "$jobs" --top-module tb_top -Mdir "$out/verilator/obj" -o sim
  lint/verilator.vlt lint/verilator_assert.vlt dv/gls/gls.vlt -f "$out/verilator/gls_top.f"
  "${rams[@]}" "$out/jice_top_netlist.v" "${models[@]}"
  $(scripts/cfg_params.sh "cfg/$cfg.cfg" gflag))
"${cmd[@]}" > "$out/verilator/build.log" 2>&1 ||
  { tail -n 20 "$out/verilator/build.log" >&2; die "Verilator build failed"; }
grep -q 'march=native' "$out"/verilator/obj/*.mk && die "the build compiles with -march=native"
echo "$tag: $test on the netlist (log: $out/verilator/$test.log)"
status=0
# shellcheck disable=SC2086
timeout 3600 "$out/verilator/obj/sim" +verilator+rand+reset+2 "+verilator+seed+$seed" \
  $plusargs > "$out/verilator/$test.log" 2>&1 || status=$?
test_ok=0
if [[ $status -eq 0 ]] && grep -q '^TEST PASSED' "$out/verilator/$test.log" &&
  ! grep -qE 'TEST FAILED|%Error|%Fatal|Assertion failed|\$fatal' "$out/verilator/$test.log"; then
  test_ok=1
fi
{ grep -E '^TEST' "$out/verilator/$test.log" || true; } | head -n 5 | sed "s/^/$tag: $test: /"

echo "$tag: synthesis: $timing"
[[ $reset_ok == 1 ]] && echo "$tag: reset from X (Icarus): PASS" ||
  echo "$tag: reset from X (Icarus): FAIL (vvp exit status $reset_status;" \
    "see $out/icarus/reset.log)" >&2
[[ $test_ok == 1 ]] && echo "$tag: $test on the netlist (Verilator): PASS" ||
  echo "$tag: $test on the netlist (Verilator): FAIL (exit status $status;" \
    "see $out/verilator/$test.log)" >&2
[[ $reset_ok == 1 && $test_ok == 1 ]] || exit 1
echo "$tag: PASS"
