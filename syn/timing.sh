#!/usr/bin/env bash
# usage: timing.sh UNIT OUT_DIR [-G Name=Value ...]
set -euo pipefail

unit=$1
out=$2
shift 2
params="$*"
repo=$(cd "$(dirname "$0")/.." && pwd)
source "$repo/syn/flow.sh"

mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out/summary.txt"
flow_libs "$out/../lib"
flow_abc_files "$out"

# synthesis
cd "$repo"
yosys -q -l "$out/yosys.log" -p "
  $macro_read
  read_slang -Irtl -f rtl/gct_prompt.f --top $unit -D SYNTHESIS -D GCT_ASAP7_MACROS \
    --unroll-limit=1000000 $params
$(flow_map_commands "$unit" "$out")
" > /dev/null

flow_sta_script "$unit" "$out" "$out/netlist.v" > "$out/sta.tcl"
openroad -no_init -exit "$out/sta.tcl" > "$out/sta.log" 2>&1

# summary
slack=$(flow_field worst_slack "$out/sta.log")
tns=$(flow_field tns "$out/sta.log")
failing=$(flow_field endpoints_failing "$out/sta.log")

cells=$(awk '$1 ~ /^[0-9]+$/ && $NF == "cells" { n = $1 } END { print n }' "$out/stat.txt")
area=$(awk '/Chip area for module/ { a = $NF } END { print a }' "$out/stat.txt")
flops=$(awk '$1 ~ /^[0-9]+$/ && $3 ~ /^DFF/ { n += $1 } END { print n + 0 }' "$out/stat.txt")
macros=$(awk '$1 ~ /^[0-9]+$/ && $3 ~ /^fake(regfile|ram7)_/ { n += $1 } END { print n + 0 }' "$out/stat.txt")
for value in "$cells" "$area" "$flops" "$macros"; do
  [[ $value =~ ^[0-9.]+$ ]] || { echo "timing.sh: unparsed $out/stat.txt" >&2; exit 1; }
done

# every row of the cell list must give a count, an area and a cell name
awk '$NF == "cells" { list = 1; next } list && NF == 0 { list = 0 }
  list && !(NF == 3 && $1 ~ /^[0-9]+$/) { bad = 1; print "timing.sh: unparsed line: " $0 }
  END { exit bad }' "$out/stat.txt" >&2
[ "$cells" -gt 0 ] && [ "$flops" -gt 0 ] || { echo "timing.sh: no cells or flops" >&2; exit 1; }

printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$unit" "${params:-default}" "$cells" "$flops" \
  "$macros" "$area" "$slack" "$tns" "$failing" | tee "$out/summary.txt"
