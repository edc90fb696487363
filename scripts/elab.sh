#!/usr/bin/env bash
# elab.sh CONFIG FILE_LIST TOP OUT_DIR: Yosys elaboration check of one configuration.
# Reads the design with SYNTHESIS defined and the configuration's parameters, runs
# hierarchy, proc and flatten, and fails on a latch outside jice_clk_gate, a combinational
# loop, a net with several drivers, a net used without a driver, a net that the front end
# left undriven (driven by x), a hierarchy error or any Yosys error.
set -euo pipefail
cfg=${1:?usage: elab.sh CONFIG FILE_LIST TOP OUT_DIR}
flist=${2:?}
top=${3:?}
out=${4:?}
params=$(scripts/cfg_params.sh "cfg/$cfg.cfg" yosys)
mkdir -p "$out"
rm -f "$out"/*.txt "$out/yosys.log"
# The clock-gate latch is the only latch of the design: the behavioral model of the
# integrated clock gate cell (jice_clk_gate.sv); any other latch is an error.
latch_sel='t:$*latch* t:$_*LATCH* %u a:src=*jice_clk_gate.sv:* %d'
status=0
TMPDIR=/tmp yosys -q -l "$out/yosys.log" -p "
  read_slang -D SYNTHESIS -f $flist --top $top $params;
  hierarchy -check -top $top;
  proc;
  flatten;
  opt_expr;
  tee -q -o $out/latches.txt select -list $latch_sel;
  tee -q -o $out/latch_src.txt dump $latch_sel;
  tee -q -o $out/check.txt check;
  tee -q -o $out/scc.txt scc;
  tee -q -o $out/bufs.txt dump t:\$buf;
  stat" >/dev/null || status=$?
fail=0
report() { echo "elab $cfg: $1" >&2; fail=1; }
[[ $status -eq 0 ]] || report "yosys exited with status $status (see $out/yosys.log)"
for f in latches latch_src check scc bufs; do
  [[ -f $out/$f.txt ]] || report "no $f report: the flow did not reach that step"
done
if [[ $fail -eq 0 ]]; then
  list() { if [[ $1 == - ]]; then tr '\n' ' '; else tr '\n' ' ' < "$1"; fi; }
  grep -q . "$out/latches.txt" &&
    report "latch outside jice_clk_gate: $(grep -o 'src "[^"]*"' "$out/latch_src.txt" | list -)"
  grep -E "multiple conflicting drivers" "$out/check.txt" && report "multiply driven net"
  grep -E "found logic loop" "$out/check.txt" && report "combinational loop (check)"
  grep -E "is used but has no driver|undriven" "$out/check.txt" && report "undriven net"
  grep -E "^Found [1-9][0-9]* SCCs?\.?$" "$out/scc.txt" && report "combinational loop (scc)"
  # The front end drives every variable or port bit that nothing assigns with x.
  awk '/cell \$buf/ {c=1} c && /connect \\A/ && /[0-9]+'"'"'[01]*x/ {x=1}
       c && /connect \\Y/ && x {print $3} /^ *end$/ {c=0; x=0}' "$out/bufs.txt" \
    > "$out/undriven.txt"
  grep -q . "$out/undriven.txt" && report "net driven by x (undriven): $(list "$out/undriven.txt")"
  grep -E "^ERROR|^Error" "$out/yosys.log" && report "error in the Yosys log"
fi
[[ $fail -eq 0 ]] || exit 1
echo "elab $cfg: PASS (no latch but the clock gate's, no loop, no undriven or multiply driven net)"
