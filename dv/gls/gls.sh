#!/usr/bin/env bash
# gls.sh CONFIG OUT_DIR JOBS: netlist checks of the synthesized jice_top of CONFIG.
# 1. Verilator: the job test dv/gls/tb_gls_jobs.sv on the RTL (rtl/jice.f), so that a bench
#    or RTL fault is told apart from a netlist one (OUT_DIR/rtl).
# 2. syn/synth.sh synthesizes jice_top (OUT_DIR/synth); the netlist's top module is renamed
#    jice_top_netlist (OUT_DIR/jice_top_netlist.v), behind the shell dv/gls/jice_top.sv.
# 3. Icarus: dv/gls/tb_gls_reset.sv from an all-X start; every control output known in reset
#    and after release.
# 4. Icarus: dv/gls/tb_gls_jobs.sv on the netlist: keys installed, GCM jobs run from the
#    vectors of dv/tests/fixtures/gcm_spec_cases.txt, output, tags and completions checked in
#    the bench's memory.
# Cell models: the platform's *RVT*.v and empty.v in $FLOW_HOME/platforms/asap7/verilog/stdcell,
# read where they are. Any step that cannot run fails the whole check; the exit status is 0
# only when every simulation passes.
set -euo pipefail
cfg=${1:?usage: gls.sh CONFIG OUT_DIR JOBS}
out=${2:?usage: gls.sh CONFIG OUT_DIR JOBS}
jobs=${3:?usage: gls.sh CONFIG OUT_DIR JOBS}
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
gflags=($(scripts/cfg_params.sh "cfg/$cfg.cfg" gflag))

# A simulation passed when it exited 0, printed TEST PASSED and no failure line.
passed() {
  [[ $1 -eq 0 ]] && grep -q '^TEST PASSED' "$2" &&
    ! grep -qE 'TEST FAILED|^ERROR|%Error|%Fatal' "$2"
}

# 1. The job test on the RTL in Verilator.
mkdir -p "$out/rtl"
echo "$tag: job test on the RTL, Verilator (log: $out/rtl/jobs.log)"
verilator --binary --timing --timescale 1ns/1ps --x-initial unique --x-assign unique \
  -j "$jobs" --top-module tb_gls_jobs -Mdir "$out/rtl/obj" -o sim lint/verilator.vlt \
  -f rtl/jice.f dv/gls/tb_gls_jobs.sv "${gflags[@]}" > "$out/rtl/build.log" 2>&1 ||
  { tail -n 20 "$out/rtl/build.log" >&2; die "Verilator build of the job test failed"; }
grep -q 'march=native' "$out"/rtl/obj/*.mk && die "the build compiles with -march=native"
status=0
timeout 600 "$out/rtl/obj/sim" +verilator+rand+reset+2 +verilator+seed+1 \
  > "$out/rtl/jobs.log" 2>&1 || status=$?
passed $status "$out/rtl/jobs.log" ||
  { tail -n 20 "$out/rtl/jobs.log" >&2; die "job test on the RTL (exit status $status)"; }
grep -E '^TEST' "$out/rtl/jobs.log" | sed "s/^/$tag: RTL: /"

# 2. Netlist.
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

# 3. and 4. Icarus on the netlist. SYNTHESIS removes the concurrent assertions of the RAM
# models, which Icarus does not run; the benches check the outputs themselves.
design=$(sed -e 's#//.*##' -e '/^ *$/d' -e '/^+incdir+/d' dv/gls/gls_design.f)
icarus() {
  local bench=$1 name=$2 pflags=() g status=0 t0
  for g in "${gflags[@]}"; do pflags+=("-P$bench.${g#-G}"); done
  echo "$tag: $name, Icarus on the netlist (log: $out/icarus/$name.log)"
  iverilog -g2012 -DSYNTHESIS -I rtl/common -s "$bench" "${pflags[@]}" \
    -o "$out/icarus/$name.vvp" $design "${rams[@]}" "$out/jice_top_netlist.v" "${models[@]}" \
    "dv/gls/$bench.sv" > "$out/icarus/$name.build.log" 2>&1 ||
    { tail -n 20 "$out/icarus/$name.build.log" >&2; die "Icarus build of $bench failed"; }
  t0=$SECONDS
  timeout 14400 vvp -n "$out/icarus/$name.vvp" > "$out/icarus/$name.log" 2>&1 || status=$?
  { grep -E '^(info|ERROR|TEST)' "$out/icarus/$name.log" || true; } | head -n 40 |
    sed "s/^/$tag: $name: /"
  echo "$tag: $name: vvp exit status $status after $((SECONDS - t0)) s"
  passed $status "$out/icarus/$name.log"
}
mkdir -p "$out/icarus"
reset_ok=0
jobs_ok=0
icarus tb_gls_reset reset && reset_ok=1
icarus tb_gls_jobs jobs && jobs_ok=1

echo "$tag: synthesis: $timing"
[[ $reset_ok == 1 ]] && echo "$tag: reset from X (Icarus): PASS" ||
  echo "$tag: reset from X (Icarus): FAIL (see $out/icarus/reset.log)" >&2
[[ $jobs_ok == 1 ]] && echo "$tag: job test on the netlist (Icarus): PASS" ||
  echo "$tag: job test on the netlist (Icarus): FAIL (see $out/icarus/jobs.log)" >&2
[[ $reset_ok == 1 && $jobs_ok == 1 ]] || exit 1
echo "$tag: PASS"
