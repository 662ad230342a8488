#!/usr/bin/env bash
# usage: subtree.sh MODULE SYNTH_DIR
# netlists of MODULE and every distinct module below it from make synth, children first
set -euo pipefail

synth=$2

walk() {
  local kid
  for kid in $(awk -F'\t' -v name="$1" '$1 == name && $4 != "-" {
    n = split($4, kids, ","); for (i = 1; i <= n; i++) { sub(/\*.*/, "", kids[i]); print kids[i] } }' \
    "$synth/modules.tsv"); do
    [[ $kid == fakeregfile_* || $kid == fakeram7_* ]] || walk "$kid"
  done
  echo "$synth/modules/$1/netlist.v"
}

[ -f "$synth/modules/$1/netlist.v" ] || { echo "subtree.sh: no netlist of $1 in $synth" >&2; exit 1; }
walk "$1" | awk '!seen[$0]++'
