#!/usr/bin/env bash
# usage: synth_top.sh OUT_DIR
set -euo pipefail

out=$1
repo=$(cd "$(dirname "$0")/.." && pwd)
source "$repo/syn/flow.sh"
parallel=${PARALLEL:-2}
memory_kb=${MEMORY_KB:-10485760}
top=gct_top

mkdir -p "$out/modules"
out=$(cd "$out" && pwd)
rm -f "$out/summary.txt" "$out/modules.txt" "$out/subtree_cells.txt"
flow_libs "$out/lib"
cd "$repo"

# peak memory and wall time of one step, from GNU time
measure() {
  local log=$1
  shift
  /usr/bin/time -v -o "$log.time" bash -c "ulimit -v $memory_kb; $*"
}

peak_mb() {
  awk -F: '/Maximum resident/ { printf "%d", $2 / 1024 }' "$1.time"
}

wall_s() {
  awk '/Elapsed \(wall clock\)/ { n = split($NF, part, ":"); s = 0
    for (i = 1; i <= n; i++) s = s * 60 + part[i]; printf "%d", s }' "$1.time"
}

# the lower of two slacks, where none stands for no path
min_slack() {
  awk -v a="$1" -v b="$2" 'BEGIN { if (a == "none") print b; else if (b == "none" || a + 0 <= b + 0) print a
    else print b }'
}

# elaboration, one module an instance, then one module a distinct body
[ "${REUSE:-0}" = 1 ] && [ -f "$out/distinct.il" ] || measure "$out/read.log" "yosys -q -l $out/read.log -p '
  $macro_read
  read_slang -Irtl -f rtl/gct_prompt.f --top $top -D SYNTHESIS -D GCT_ASAP7_MACROS \
    --keep-hierarchy --unroll-limit=1000000
  hierarchy -check -top $top
  write_rtlil $out/hier.il
' > /dev/null"
[ "${REUSE:-0}" = 1 ] && [ -f "$out/distinct.il" ] \
  || python3 syn/distinct.py "$out/hier.il" "\\$top" "$out/distinct.il" "$out/modules.tsv" \
  | tee "$out/distinct.txt"

# rows of modules.tsv: name, module, instances, children as name*count, first instance
mapfile -t names < <(awk -F'\t' '$2 !~ /^fake(regfile|ram7)_/ { print $1 }' "$out/modules.tsv")
children_of() {
  awk -F'\t' -v name="$1" '$1 == name && $4 != "-" {
    n = split($4, kids, ","); for (i = 1; i <= n; i++) { sub(/\*.*/, "", kids[i]); print kids[i] } }' \
    "$out/modules.tsv"
}

# every module mapped alone, its submodules as black boxes. REUSE=1 keeps the netlists of
# an earlier run, for a new timing pass only.
map_module() {
  local name=$1 dir=$out/modules/$1 kids
  [ "${REUSE:-0}" = 1 ] && [ -f "$dir/map.ok" ] && return 0
  mkdir -p "$dir"
  rm -f "$dir/map.ok"
  flow_abc_files "$dir"
  kids=$(children_of "$name" | { grep -Ev '^fake(regfile|ram7)_' || true; } | tr '\n' ' ')
  measure "$dir/yosys.log" "yosys -q -l $dir/yosys.log -p '
    $macro_read
    read_rtlil $out/distinct.il
    ${kids:+blackbox $kids}
$(flow_map_commands "$name" "$dir")
' > /dev/null" && touch "$dir/map.ok"
}

# Every module is timed with its submodules as the timing models written by their own
# runs, so the modules are timed level by level from the leaves, and the whole design is
# linked from the models of its units.
time_module() {
  local name=$1 dir=$out/modules/$1 kid
  [ "${REUSE:-0}" = 1 ] && [ -f "$dir/sta.ok" ] && [ -s "$dir/$name.lib" ] && return 0
  rm -f "$dir/sta.ok" "$dir/$name.lib"
  # OpenROAD names a LEF library after its file, and a second file of the same name is
  # dropped, so each stub is named after its module
  python3 syn/lef_stub.py "$dir/netlist.v" "$name" > "$dir/$name.lef"
  sta_models=""
  for kid in $(children_of "$name" | { grep -Ev '^fake(regfile|ram7)_' || true; }); do
    sta_models+=" $out/modules/$kid/$kid"
  done
  sta_model_out=$dir/$name.lib flow_sta_script "$name" "$dir" "$dir/netlist.v" > "$dir/sta.tcl"
  measure "$dir/sta.log" "openroad -no_init -exit $dir/sta.tcl > $dir/sta.log 2>&1" \
    && [ -s "$dir/$name.lib" ] && touch "$dir/sta.ok"
}

# depth of a module above its deepest leaf
declare -A level
level_of() {
  local name=$1 kid depth=0 below
  if [ -z "${level[$name]:-}" ]; then
    for kid in $(children_of "$name" | { grep -Ev '^fake(regfile|ram7)_' || true; }); do
      below=$(level_of "$kid")
      [ "$below" -lt "$depth" ] || depth=$((below + 1))
    done
    level[$name]=$depth
  fi
  echo "${level[$name]}"
}

run_all() {
  local step=$1 name
  shift
  for name in "$@"; do
    while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n || true; done
    "$step" "$name" &
  done
  wait || true
}

run_all map_module "${names[@]}"

# cells of a module and everything below it
declare -A size
subtree_cells() {
  local name=$1 kid count total entry
  if [ -z "${size[$name]:-}" ]; then
    total=$(awk '$1 ~ /^[0-9]+$/ && $NF == "cells" { n = $1 } END { print n }' \
      "$out/modules/$name/stat.txt")
    for entry in $(awk -F'\t' -v name="$name" '$1 == name && $4 != "-" { gsub(/,/, " ", $4); print $4 }' \
      "$out/modules.tsv"); do
      kid=${entry%\**}
      count=${entry#*\*}
      [[ $kid == fakeregfile_* || $kid == fakeram7_* ]] && continue
      subtree_cells "$kid" > /dev/null
      total=$((total - count + count * size[$kid]))
    done
    size[$name]=$total
  fi
  echo "${size[$name]}"
}

for name in "${names[@]}"; do
  [ -f "$out/modules/$name/map.ok" ] || { echo "synth_top.sh: $name not mapped" >&2; exit 1; }
  level_of "$name" > /dev/null
  subtree_cells "$name" > /dev/null
done
depth=0
while :; do
  batch=()
  for name in "${names[@]}"; do
    [ "${level[$name]}" -eq "$depth" ] && batch+=("$name")
  done
  [ "${#batch[@]}" -gt 0 ] || break
  run_all time_module "${batch[@]}"
  depth=$((depth + 1))
done

# One row a module, its own cells and the slack of its own run and of its subtree. A run
# sees the paths between registers below it only through the timing models, so the
# subtree adds the slack between registers of every module below.
status=0
declare -A internal
for name in "${names[@]}"; do
  dir=$out/modules/$name
  row=$(awk -F'\t' -v name="$name" '$1 == name { print $2 "\t" $3 }' "$out/modules.tsv")
  if [ ! -f "$dir/map.ok" ]; then
    echo "synth_top.sh: $name not mapped, see $dir/yosys.log" >&2
    status=1
    continue
  fi
  cells=$(awk '$1 ~ /^[0-9]+$/ && $NF == "cells" { n = $1 } END { print n }' "$dir/stat.txt")
  own=$(awk '$1 ~ /^[0-9]+$/ && $NF ~ /^gct_/ { n += $1 } END { print n + 0 }' "$dir/stat.txt")
  area=$(awk '/Chip area for module/ { a = $NF } END { print a }' "$dir/stat.txt")
  flops=$(awk '$1 ~ /^[0-9]+$/ && $NF ~ /^DFF/ { n += $1 } END { print n + 0 }' "$dir/stat.txt")
  macros=$(awk '$1 ~ /^[0-9]+$/ && $NF ~ /^fake(regfile|ram7)_/ { n += $1 } END { print n + 0 }' \
    "$dir/stat.txt")
  # a module of submodules only has no area line of its own
  [ -n "$area" ] || [ "$cells" != "$own" ] || area=0
  for value in "$cells" "$area" "$flops" "$macros"; do
    [[ $value =~ ^[0-9.]+$ ]] || { echo "synth_top.sh: unparsed $dir/stat.txt" >&2; exit 1; }
  done
  cells=$((cells - own))
  if [ -f "$dir/sta.ok" ]; then
    timing=""
    for key in worst_slack tns endpoints_failing; do
      timing+="$(flow_field $key "$dir/sta.log")"$'\t'
    done
    for key in input_slack output_slack through_slack internal_slack; do
      value=$(awk -v key=$key '$1 == key { print $2 }' "$dir/sta.log")
      [[ $value =~ ^(-?[0-9.]+|none)$ ]] || { echo "synth_top.sh: no $key in $dir/sta.log" >&2; exit 1; }
      timing+="$value"$'\t'
    done
    internal[$name]=$value
    subtree=$(flow_field worst_slack "$dir/sta.log")
    for kid in $(children_of "$name" | { grep -Ev '^fake(regfile|ram7)_' || true; }); do
      [ -n "${internal[$kid]:-}" ] || { subtree="not timed"; break; }
      internal[$name]=$(min_slack "${internal[$name]}" "${internal[$kid]}")
      subtree=$(min_slack "$subtree" "${internal[$kid]}")
    done
    [ "$subtree" != "not timed" ] || status=1
    timing+="$subtree"$'\t'
    sta_figures="$(peak_mb "$dir/sta.log")"$'\t'"$(wall_s "$dir/sta.log")"
  else
    timing=$(printf 'not timed\t-\t-\t-\t-\t-\t-\t-\t')
    sta_figures=$(printf -- '-\t-')
    status=1
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s%s\t%s\t%s\n' "$name" "$row" "$(subtree_cells "$name")" \
    "$cells" "$flops" "$macros" "$area" "$timing" "$(peak_mb "$dir/yosys.log")" \
    "$(wall_s "$dir/yosys.log")" "$sta_figures" >> "$out/modules.txt"
done
[ "$status" -eq 0 ] || exit 1

# totals of the whole hierarchy, from each module's own figures times its instances
awk -F'\t' '{ cells += $3 * $5; flops += $3 * $6; macros += $3 * $7; area += $3 * $8 }
  END { printf "cells %d\nflops %d\nmacros %d\narea %.0f\n", cells, flops, macros, area }' \
  "$out/modules.txt" | tee "$out/stat.txt"

# One netlist file a module in Yosys JSON, with the cell pin directions from Liberty. Each
# module is converted by a run of its own, because a single run for all modules had not
# passed gct_seed after 17 minutes, where a run of its own takes under a minute.
json_module() {
  local name=$1 dir=$out/modules/$1
  [ "${REUSE:-0}" = 1 ] && [ -f "$dir/json.ok" ] && return 0
  rm -f "$dir/json.ok"
  measure "$dir/json.log" "yosys -q -l $dir/json.log -p '
    $(for lib in $libs $macro_libs; do printf 'read_liberty -lib %s; ' "$lib"; done)
    read_verilog $dir/netlist.v
    write_json $dir/netlist.json
' > /dev/null" && touch "$dir/json.ok"
}
run_all json_module "${names[@]}"
for name in "${names[@]}"; do
  [ -f "$out/modules/$name/json.ok" ] || { echo "synth_top.sh: no JSON netlist of $name" >&2; exit 1; }
done

# The whole design as linked from the unit models, and a bound from the units' own port
# figures as a cross-check. A path between units leaves a register of the sender and ends
# in one of the receiver, so its slack is at least the sender's output slack plus the
# receiver's input slack less 838 ps, which is twice the 1,505 ps that a unit run leaves a
# port path less the 2,172 ps of the cycle after uncertainty.
units=$(awk -F'\t' -v top="$top" '$1 == top { gsub(/\*[0-9]+/, "", $4); gsub(/,/, " ", $4); print $4 }' \
  "$out/modules.tsv")
awk -F'\t' -v units=" $units " -v top="$top" '
  index(units, " " $1 " ") {
    printf "%s\t%d\t%s\t%s\t%s\t%s\n", $1, $4, $9, $16, $19, $20 > units_file
    if ($1 == "gct_rst_sync" || $12 == "none" || $13 == "none") next
    if (in_min == "" || $12 < in_min) { in_min = $12; in_unit = $1 }
    if (out_min == "" || $13 < out_min) { out_min = $13; out_unit = $1 }
    if (worst == "" || $16 < worst) { worst = $16; worst_unit = $1 }
  }
  $1 == top { top_own = $9; top_slack = $16; top_cells = $4; top_peak = $19; top_time = $20 }
  { peak = $19 > peak ? $19 : peak; map_peak = $17 > map_peak ? $17 : map_peak
    map_time += $18; sta_time += $20 }
  END {
    printf "worst unit slack %s (%s)\n", worst, worst_unit
    printf "worst input slack %s (%s), worst output slack %s (%s)\n", in_min, in_unit, out_min, out_unit
    printf "between units at least %.1f\n", in_min + out_min - 838
    printf "whole design worst slack %s, top level %s, %d cells\n", top_slack, top_own, top_cells
    printf "top level timing %d s, %s MB\n", top_time, top_peak
    printf "mapping %d s, peak %d MB, timing %d s, peak %d MB\n", map_time, map_peak, sta_time, peak
  }' units_file="$out/units.txt" "$out/modules.txt" | tee "$out/top_timing.txt"

# the unit outputs, which the figure between units relies on
units="gct_ctrl gct_unpack gct_router gct_stubmem gct_seed gct_match gct_kf gct_dupr gct_format gct_monitor"
boundary_status=0
for unit in $units; do
  mkdir -p "$out/boundary/$unit"
  files=$(syn/subtree.sh "$unit" "$out") && cat $files > "$out/boundary/$unit/netlist.v" \
    || boundary_status=1
  NETLIST="$out/boundary/$unit/netlist.v" syn/boundary_unit.sh "$unit" "$out/boundary/$unit" \
    > /dev/null || boundary_status=1
  cat "$out/boundary/$unit/boundary.txt" 2> /dev/null || echo "$unit no boundary result"
done > "$out/boundary.txt"
cat "$out/boundary.txt"
exit $boundary_status
