#!/usr/bin/env bash
# cfg_params.sh CFG_FILE STYLE: print the jice_top parameter overrides of a configuration.
# CFG_FILE holds NAME=VALUE lines and # comments. STYLE: "gflag" prints -GNAME=VALUE
# (Verilator, slang), "yosys" prints -G NAME=VALUE (Yosys read_slang). Any other line is an
# error: a configuration that cannot be read fails the build.
set -euo pipefail
cfg=${1:?usage: cfg_params.sh CFG_FILE gflag|yosys}
style=${2:?usage: cfg_params.sh CFG_FILE gflag|yosys}
[[ -f $cfg ]] || { echo "cfg_params.sh: no such configuration file: $cfg" >&2; exit 1; }
n=0
out=()
while IFS= read -r line || [[ -n $line ]]; do
  line=${line%%#*}
  line=${line//[[:space:]]/}
  [[ -z $line ]] && continue
  if [[ ! $line =~ ^[A-Z][A-Z0-9_]*=[0-9A-Za-z_\']+$ ]]; then
    echo "cfg_params.sh: $cfg: cannot parse line: $line" >&2
    exit 1
  fi
  case $style in
    gflag) out+=("-G$line") ;;
    yosys) out+=("-G" "$line") ;;
    *) echo "cfg_params.sh: unknown style $style" >&2; exit 1 ;;
  esac
  n=$((n + 1))
done < "$cfg"
[[ $n -gt 0 ]] || { echo "cfg_params.sh: $cfg sets no parameter" >&2; exit 1; }
echo "${out[*]}"
