#!/usr/bin/env bash
# formal.sh OUT_DIR SBY_FILE...: run SymbiYosys proofs from the repository root. Every task
# of every file must end in PASS; a failed, undecided (UNKNOWN), timed-out or crashed task,
# or a task with no status line, fails the run.
set -euo pipefail
out=${1:?usage: formal.sh OUT_DIR SBY_FILE...}
shift
[[ $# -gt 0 ]] || { echo "formal: no .sby file given" >&2; exit 1; }
mkdir -p "$out"
fail=0
for sby in "$@"; do
  [[ -f $sby ]] || { echo "formal: no such file $sby" >&2; fail=1; continue; }
  name=$(basename "$sby" .sby)
  log="$out/$name.log"
  rc=0
  timeout 1200 sby -f --prefix "$out/$name" "$sby" > "$log" 2>&1 || rc=$?
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby" | grep -vE '^\[|^\s*(#|$)' | awk '{print $1}' || true)
  [[ -n $tasks ]] || tasks=$name
  for t in $tasks; do
    dir="$out/$name"; [[ $t == "$name" ]] || dir="$out/${name}_$t"
    status=$(grep -hoE 'DONE \([A-Z]+' "$dir/logfile.txt" 2>/dev/null | tail -1 | cut -c7- || true)
    if [[ $status == PASS ]]; then
      echo "PASS formal $name $t"
    else
      echo "FAIL formal $name $t: ${status:-no result} (see $dir/logfile.txt)"
      grep -h "failed assertion" "$dir/logfile.txt" 2>/dev/null | sed 's/^/  /' || true
      fail=1
    fi
  done
  [[ $rc -eq 0 ]] || { echo "FAIL formal $name: sby exited with status $rc (see $log)"; fail=1; }
done
[[ $fail -eq 0 ]] || { echo "formal: FAIL"; exit 1; }
echo "formal: PASS"
