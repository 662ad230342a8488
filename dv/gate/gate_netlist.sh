#!/usr/bin/env bash
# usage: gate_netlist.sh UNIT SYNTH_DIR OUT_FILE
# The netlist of UNIT and every module below it, with each cell replaced by the logic of its
# Liberty function so that Verilator reads assignments rather than cell instances. A unit
# other than gct_top is renamed UNIT_gate, for the wrapper of gate_wrap.py.
set -euo pipefail

unit=$1
synth=$2
out=$3
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
export TMPDIR=/tmp

netlists=$(syn/subtree.sh "$unit" "$synth" | tr '\n' ' ')
rename=""
[ "$unit" = gct_top ] || rename="rename $unit ${unit}_gate"

yosys -q -l "$out.log" -p "
  read_liberty -ignore_miss_func $synth/lib/AO_RVT_SS_nldm_211120.lib \
    $synth/lib/INVBUF_RVT_SS_nldm_220122.lib $synth/lib/OA_RVT_SS_nldm_211120.lib \
    $synth/lib/SIMPLE_RVT_SS_nldm_211120.lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  read_liberty -lib $lib_dir/fakeregfile_64x64.lib
  read_liberty -lib $lib_dir/fakeregfile_32x46.lib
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
