# mapping and timing steps shared by timing.sh and synth_top.sh, sourced after repo is set
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
lef_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lef
seq_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
macro_libs="$lib_dir/fakeregfile_64x64.lib $lib_dir/fakeregfile_32x46.lib $lib_dir/fakeregfile_128x64.lib
  $lib_dir/fakeram7_2048x39.lib"
macro_read=$(for lib in $macro_libs; do printf 'read_liberty -lib %s; ' "$lib"; done)
macro_args=$(for lib in $macro_libs; do printf -- '-liberty %s ' "$lib"; done)
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
export TMPDIR=/tmp

# slow corner, RVT, unpacked once into lib_cache
flow_libs() {
  local lib_cache=$1 name
  libs=""
  mkdir -p "$lib_cache"
  for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
    SIMPLE_RVT_SS_nldm_211120; do
    [ -f "$lib_cache/$name.lib" ] || {
      gunzip -c "$lib_dir/asap7sc7p5t_$name.lib.gz" > "$lib_cache/$name.lib.tmp.$$"
      mv "$lib_cache/$name.lib.tmp.$$" "$lib_cache/$name.lib"
    }
    libs="$libs $lib_cache/$name.lib"
  done
  libs="$libs $seq_lib"
  lib_args=$(for lib in $libs; do printf -- '-liberty %s ' "$lib"; done)
}

# one balancing and mapping round, then buffering and sizing. The balancing is needed
# because the one-hot to index loops of the arbiter elaborate to linear OR chains.
flow_abc_files() {
  local out=$1
  printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "$out/abc.constr"
  printf '%s\n' '&get -n' '&st' '&syn2' '&if -g -K 6' '&synch2' '&nf' '&put' 'buffer -c' topo \
    'stime -c' 'upsize -c' 'dnsize -c' > "$out/abc.script"
}

# yosys commands from a read design to the written netlist
flow_map_commands() {
  local unit=$1 out=$2
  cat << EOF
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
  tee -q -o $out/stat.txt stat $lib_args $macro_args
  write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
EOF
}

# timing at the slow corner, setup only, after fanout buffering. Recovery checks are left
# out because the reset is released through the synchronizer.
# sta_models names the timing models and LEF stubs of submodules to read, and sta_model_out
# the file to write the unit's own timing model to
flow_sta_script() {
  local unit=$1 out=$2 netlist model lef
  shift 2
  cat << EOF
foreach lib {$libs $macro_libs} { read_liberty \$lib }
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
EOF
  for lef in $macro_libs; do
    lef=${lef##*/}
    echo "read_lef $lef_dir/${lef%.lib}.lef"
  done
  for model in ${sta_models:-}; do
    echo "read_liberty $model.lib"
    echo "read_lef $model.lef"
  done
  for netlist in "$@"; do
    echo "read_verilog $netlist"
  done
  cat << EOF
link_design $unit
# Input delays are set only on the ports that reach a timing arc. Every input delay seeds a
# tag of its own, and OpenSTA hashes these tags alike, so each arrival search took time
# quadratic in the number of delays and did not end within 31 minutes for the 32,596
# constant bank inputs of the router. A port whose loads have no arc (a model pin has none
# where the submodule leaves the input unused) starts no path, so no figure changes. The
# list is made before the constraints are read, because repair_design crashed after
# unset_input_delay.
proc live_input {port} {
  foreach wire [get_timing_edges -from \$port] {
    set pin [get_property \$wire to_pin]
    if { [get_property \$pin is_port]
         || [llength [get_timing_edges -from \$pin]] > 0
         || [llength [get_timing_edges -to \$pin]] > 1 } {
      return 1
    }
  }
  return 0
}
set live_inputs {}
set idle_inputs 0
foreach port [all_inputs] {
  if { [get_full_name \$port] ne "clk_i" && [live_input \$port] } {
    lappend live_inputs \$port
  } else {
    incr idle_inputs
  }
}
set data_inputs {}
read_sdc $repo/syn/constraints.sdc
puts "inputs_timed [llength \$live_inputs] idle \$idle_inputs"

# The tags of the delays of one clock still share a bucket, so the live inputs are spread
# over virtual clocks of the same waveform as clk, 256 ports to a clock. The clocks are
# ideal, so the reference pin of the constraints would add no latency and is left out.
set input_groups {}
for {set first 0} {\$first < [llength \$live_inputs]} {incr first 256} {
  set clock clk_in[expr {\$first / 256}]
  create_clock -name \$clock -period [get_property [get_clocks clk] period]
  lappend input_groups \$clock [lrange \$live_inputs \$first [expr {\$first + 255}]]
}
proc input_delays {min_max delay} {
  foreach {clock ports} \$::input_groups {
    set_input_delay -clock \$clock \$min_max \$delay \$ports
  }
}
input_delays -max \$input_max
input_delays -min \$input_min

set sta_recovery_removal_checks_enabled 0
set_dont_use [get_lib_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}]
set_max_fanout 16 [current_design]
repair_design -pre_placement
report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1 > $out/paths.txt
puts "worst_slack [format %.1f [worst_slack -max]]"
puts "tns [format %.1f [total_negative_slack -max]]"
puts "endpoints_failing [llength [find_timing_paths -path_delay max -slack_max 0 -group_path_count 100000 -endpoint_path_count 1]]"
proc first_slack {paths} {
  if {[llength \$paths] == 0} { return none }
  return [format %.1f [get_property [lindex \$paths 0] slack]]
}
proc port_slack {args} {
  if { [llength \$::live_inputs] == 0 } { return none }
  return [first_slack [find_timing_paths -from \$::live_inputs {*}\$args -path_delay max]]
}
puts "through_slack [port_slack -to [all_outputs]]"

# Paths from the inputs to registers, then from registers to the outputs, then between
# registers. Each time the other ports get a delay that leaves their paths far from
# critical. The port delays keep the reference pin that the constraints chose.
set far -100000
proc port_delays {input output} {
  input_delays -max \$input
  set_output_delay -clock clk -max \$output -reference_pin \$::reference [all_outputs]
}
port_delays \$input_max \$far
puts "input_slack [port_slack]"
port_delays \$far \$output_max
puts "output_slack [first_slack [find_timing_paths -to [all_outputs] -path_delay max]]"
port_delays \$far \$far
set internal [worst_slack -max]
puts "internal_slack [expr {\$internal > -\$far / 2 ? "none" : [format %.1f \$internal]}]"
port_delays \$input_max \$output_max

# read and address paths of the register files and RAMs
set macros [get_cells -hierarchical *u_macro]
if { [llength \$macros] > 0 } {
  report_checks -path_delay max -from \$macros -group_path_count 5 -fields {fanout} -digits 1 \
    > $out/macro_paths.txt
  report_checks -path_delay max -to \$macros -group_path_count 5 -fields {fanout} -digits 1 \
    >> $out/macro_paths.txt
  puts "macro_read_slack [first_slack [find_timing_paths -from \$macros -path_delay max]]"
  puts "macro_write_slack [first_slack [find_timing_paths -to \$macros -path_delay max]]"
}
EOF
  [ -z "${sta_model_out:-}" ] || echo "write_timing_model -library_name ${unit}_model $sta_model_out"
}

# one figure of the timing log, or an error
flow_field() {
  local value
  value=$(awk -v key="$1" '$1 == key { print $2 }' "$2")
  [[ $value =~ ^-?[0-9.]+$ ]] || { echo "flow.sh: no $1 in $2" >&2; return 1; }
  echo "$value"
}
