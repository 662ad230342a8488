#!/usr/bin/env bash
# usage: timing.sh UNIT OUT_DIR [-G Name=Value ...]
set -euo pipefail

unit=$1
out=$2
shift 2
params="$*"
repo=$(cd "$(dirname "$0")/.." && pwd)
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
export TMPDIR=/tmp

mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out/summary.txt"

# slow corner, RVT
libs=""
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  [ -f "$out/../lib/$name.lib" ] || {
    mkdir -p "$out/../lib"
    gunzip -c "$lib_dir/asap7sc7p5t_$name.lib.gz" > "$out/../lib/$name.lib"
  }
  libs="$libs $out/../lib/$name.lib"
done
seq_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
macro_libs="$lib_dir/fakeregfile_64x64.lib $lib_dir/fakeregfile_32x46.lib"
libs="$libs $seq_lib"
lib_args=$(for lib in $libs; do printf -- '-liberty %s ' "$lib"; done)
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"

printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "$out/abc.constr"

# one balancing and mapping round, then buffering and sizing. The balancing is needed
# because the one-hot to index loops of the arbiter elaborate to linear OR chains.
printf '%s\n' '&get -n' '&st' '&syn2' '&if -g -K 6' '&synch2' '&nf' '&put' 'buffer -c' topo \
  'stime -c' 'upsize -c' 'dnsize -c' > "$out/abc.script"

# synthesis
cd "$repo"
yosys -q -l "$out/yosys.log" -p "
  $(for lib in $macro_libs; do echo "read_liberty -lib $lib;"; done)
  read_slang -Irtl -f rtl/gct_prompt.f --top $unit -D SYNTHESIS -D GCT_ASAP7_MACROS \
    --unroll-limit=1000000 $params
  hierarchy -check -top $unit
  synth -top $unit -flatten -booth -noabc
  chformal -remove
  opt -purge
  rename -wire -suffix _reg t:\$_*DFF*
  dfflibmap -liberty $seq_lib $dont_use
  opt
  setundef -zero
  abc -script $out/abc.script $lib_args $dont_use -constr $out/abc.constr -D 2222
  splitnets
  opt_clean -purge
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  tee -q -o $out/stat.txt stat $lib_args $(for lib in $macro_libs; do printf -- '-liberty %s ' "$lib"; done)
  write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
" > /dev/null

# timing at the slow corner, setup only, after fanout buffering. Recovery checks are left
# out because the reset is released through the synchronizer.
lef_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lef
cat > "$out/sta.tcl" << EOF
foreach lib {$libs $macro_libs} { read_liberty \$lib }
foreach lef {asap7_tech_1x_201209 asap7sc7p5t_28_R_1x_220121a fakeregfile_64x64 fakeregfile_32x46} {
  read_lef $lef_dir/\$lef.lef
}
read_verilog $out/netlist.v
link_design $unit
read_sdc $repo/syn/constraints.sdc
set sta_recovery_removal_checks_enabled 0
set_dont_use [get_lib_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}]
set_max_fanout 16 [current_design]
repair_design -pre_placement
report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1 > $out/paths.txt
puts "worst_slack [format %.1f [worst_slack -max]]"
puts "tns [format %.1f [total_negative_slack -max]]"
puts "endpoints_failing [llength [find_timing_paths -path_delay max -slack_max 0 -group_path_count 100000 -endpoint_path_count 1]]"
EOF
openroad -no_init -exit "$out/sta.tcl" > "$out/sta.log" 2>&1

# summary
field() {
  local value
  value=$(awk -v key="$1" '$1 == key { print $2 }' "$out/sta.log")
  [[ $value =~ ^-?[0-9.]+$ ]] || { echo "timing.sh: no $1 in $out/sta.log" >&2; exit 1; }
  echo "$value"
}
slack=$(field worst_slack)
tns=$(field tns)
failing=$(field endpoints_failing)

cells=$(awk '$1 ~ /^[0-9]+$/ && $NF == "cells" { n = $1 } END { print n }' "$out/stat.txt")
area=$(awk '/Chip area for module/ { a = $NF } END { print a }' "$out/stat.txt")
flops=$(awk '$1 ~ /^[0-9]+$/ && $3 ~ /^DFF/ { n += $1 } END { print n + 0 }' "$out/stat.txt")
macros=$(awk '$1 ~ /^[0-9]+$/ && $3 ~ /^fakeregfile/ { n += $1 } END { print n + 0 }' "$out/stat.txt")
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
