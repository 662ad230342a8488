#!/usr/bin/env bash
# usage: boundary_unit.sh UNIT OUT_DIR [-G Name=Value ...]
set -euo pipefail

unit=$1
out=$2
shift 2
params="$*"
repo=$(cd "$(dirname "$0")/.." && pwd)
source "$repo/syn/flow.sh"

mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out/netlist.json" "$out/boundary.txt"
cd "$repo"

# generic gates are enough here, the register file macros stay black boxes
/usr/bin/time -v -o "$out/yosys.time" yosys -q -l "$out/yosys.log" -p "
  $macro_read
  read_slang -Irtl -f rtl/gct_prompt.f --top $unit -D SYNTHESIS -D GCT_ASAP7_MACROS \
    --unroll-limit=1000000 $params
  hierarchy -check -top $unit
  synth -top $unit -flatten -noabc
  chformal -remove
  opt_clean -purge
  write_json $out/netlist.json
" > /dev/null

python3 syn/boundary.py --unit "$out/netlist.json" "$unit" > "$out/boundary.txt" || status=$?
peak=$(awk -F: '/Maximum resident/ { printf "%d", $2 / 1024 }' "$out/yosys.time")
sed -i "1s/\$/\t${params:-default}\tpeak $peak MB/" "$out/boundary.txt"
cat "$out/boundary.txt"
exit "${status:-0}"
