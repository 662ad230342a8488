#!/usr/bin/env bash
# usage: boundary_unit.sh UNIT OUT_DIR [-G Name=Value ...]
#        NETLIST=FILE boundary_unit.sh UNIT OUT_DIR checks a netlist already mapped
set -euo pipefail

unit=$1
out=$2
shift 2
params="$*"
repo=$(cd "$(dirname "$0")/.." && pwd)
source "$repo/syn/flow.sh"

# The APB response leaves the block and, as the protocol expects of a slave, is decoded
# from the access in the same cycle. It reaches no other unit, so it may follow the inputs.
declare -A allowed=([gct_ctrl]="prdata_o pready_o pslverr_o")

mkdir -p "$out"
out=$(cd "$out" && pwd)
netlist=$(realpath -m "${NETLIST:-$out/netlist.v}")
rm -f "$out/boundary.txt" "$out/sta.log" "$out/through.txt"
flow_libs "$out/../lib"
cd "$repo"

# synthesis as for the timing runs
peak=none
status=0
if [ -z "${NETLIST:-}" ]; then
  rm -f "$netlist"
  flow_abc_files "$out"
  /usr/bin/time -v -o "$out/yosys.time" yosys -q -l "$out/yosys.log" -p "
    $macro_read
    read_slang -Irtl -f rtl/gct_prompt.f --top $unit -D SYNTHESIS -D GCT_ASAP7_MACROS \
      --unroll-limit=1000000 $params
  $(flow_map_commands "$unit" "$out")
  " > /dev/null || status=1
  peak=$(awk -F: '/Maximum resident/ { printf "%d MB", $2 / 1024 }' "$out/yosys.time")
fi

# Every output bit is classed by the paths that reach it: one from a data input, one
# launched by a register or register file on clk, or none for a constant. Preset and
# clear arcs stay off, so the asynchronous reset reaches no output.
cat > "$out/boundary.tcl" << EOF
foreach lib {$libs $macro_libs} { read_liberty \$lib }
read_verilog $netlist
link_design $unit
set sta_preset_clear_arcs_enabled 0
create_clock -name clk -period 2222 [get_ports clk_i]
set inputs [all_inputs -no_clocks]
set allowed {${allowed[$unit]:-}}

proc port_of {pin} {
  regsub {\[[0-9]+\]$} [get_full_name \$pin] {} port
  return \$port
}
proc find_to_outputs {args} {
  return [find_timing_paths {*}\$args -to [all_outputs] -unconstrained \
    -group_path_count 10000000 -endpoint_path_count 1]
}

report_checks -from \$inputs -to [all_outputs] -unconstrained -group_path_count 20 > $out/through.txt
set counts [dict create registered 0 from_input 0 unclocked 0 allowed 0]
set failing {}
set classed {}
foreach path [find_to_outputs -from \$inputs] {
  set port [port_of [get_property \$path endpoint]]
  dict set classed [get_full_name [get_property \$path endpoint]] 1
  if { [lsearch -exact \$allowed \$port] >= 0 } {
    dict incr counts allowed
  } else {
    dict incr counts from_input
    lappend failing \$port
  }
}
foreach path [find_to_outputs] {
  set end [get_full_name [get_property \$path endpoint]]
  if { [dict exists \$classed \$end] } continue
  set start [get_property \$path startpoint]
  set clock [get_property \$path startpoint_clock]
  if { ![get_property \$start is_port] && \$clock ne "" && [get_name \$clock] eq "clk" } {
    dict incr counts registered
  } elseif { [lsearch -exact \$allowed [port_of \$end]] >= 0 } {
    dict incr counts allowed
  } else {
    dict incr counts unclocked
    lappend failing [port_of \$end]
  }
}
set outputs [llength [all_outputs]]
puts "outputs \$outputs"
dict for {name count} \$counts { puts "\$name \$count" }
puts "constant [expr {\$outputs - [dict get \$counts registered] - [dict get \$counts from_input] \
  - [dict get \$counts unclocked] - [dict get \$counts allowed]}]"
puts "failing [lsort -unique \$failing]"
EOF
if [ -f "$netlist" ]; then
  sta -no_init -exit "$out/boundary.tcl" > "$out/sta.log" 2>&1 || status=1
else
  echo "boundary_unit.sh: no netlist $netlist" > "$out/sta.log"
  status=1
fi

# summary, failing when a figure is missing
declare -A count
for name in outputs registered constant from_input unclocked allowed; do
  count[$name]=$(flow_field "$name" "$out/sta.log" 2> /dev/null) || { count[$name]=-; status=1; }
done
failing=$(awk '$1 == "failing" { $1 = ""; print substr($0, 2) }' "$out/sta.log")
[ "${count[from_input]}" = 0 ] && [ "${count[unclocked]}" = 0 ] || status=1
if [ $status -eq 0 ]; then
  verdict=PASS
elif [ -n "$failing" ]; then
  verdict="FAIL $failing"
else
  verdict="FAIL no result in $out/sta.log"
fi
printf '%s\t%s\tregister %s\tconstant %s\tfrom input %s\tnot from a register %s\tallowed %s\tpeak %s\t%s\n' \
  "$unit" "${params:-default}" "${count[registered]}" "${count[constant]}" "${count[from_input]}" \
  "${count[unclocked]}" "${count[allowed]}" "$peak" "$verdict" | tee "$out/boundary.txt"
exit $status
