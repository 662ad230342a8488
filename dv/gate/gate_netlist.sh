#!/usr/bin/env bash
# usage: gate_netlist.sh UNIT SYNTH_DIR OUT_FILE
# The netlist of UNIT and every module below it, with each cell replaced by the logic of its
# Liberty function so that Verilator reads assignments rather than cell instances. A unit
# other than gct_top is renamed UNIT_gate, for the wrapper of gate_wrap.py.
set -euo pipefail

unit=$1
synth=$2
out=$3
source syn/flow.sh
flow_libs "$synth/lib"

netlists=$(syn/subtree.sh "$unit" "$synth" | tr '\n' ' ')
rename=""
[ "$unit" = gct_top ] || rename="rename $unit ${unit}_gate"

yosys -q -l "$out.log" -p "
  read_liberty -ignore_miss_func $libs
  $macro_read
  read_verilog $netlists
  hierarchy -check -top $unit
  setattr -mod -set keep_hierarchy 1 gct_*
  flatten
  hierarchy -top $unit
  opt_clean -purge
  $rename
  write_verilog -noattr $out.long
" > /dev/null

# Verilator reads at most 40,000 tokens a line, and a wide port connection can hold more
awk '{ if (length($0) > 20000) gsub(/, /, ",\n  "); print }' "$out.long" > "$out"
rm "$out.long"
