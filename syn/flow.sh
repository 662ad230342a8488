# mapping and timing steps shared by timing.sh and synth_top.sh, sourced after repo is set
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
lef_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lef
seq_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
macro_libs="$lib_dir/fakeregfile_64x64.lib $lib_dir/fakeregfile_32x46.lib"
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
# sta_models names the timing models and LEF stubs of submodules to read, sta_model_out
# the file to write the unit's own timing model to, and sta_repair=0 leaves out the fanout
# buffering
flow_sta_script() {
  local unit=$1 out=$2 netlist model
  shift 2
  cat << EOF
foreach lib {$libs $macro_libs} { read_liberty \$lib }
foreach lef {asap7_tech_1x_201209 asap7sc7p5t_28_R_1x_220121a fakeregfile_64x64 fakeregfile_32x46} {
  read_lef $lef_dir/\$lef.lef
}
EOF
  for model in ${sta_models:-}; do
    echo "read_liberty $model.lib"
    echo "read_lef $model.lef"
  done
  for netlist in "$@"; do
    echo "read_verilog $netlist"
  done
  cat << EOF
link_design $unit
read_sdc $repo/syn/constraints.sdc
set sta_recovery_removal_checks_enabled 0
set_dont_use [get_lib_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}]
set_max_fanout 16 [current_design]
$([ "${sta_repair:-1}" = 1 ] && echo "repair_design -pre_placement")
report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1 > $out/paths.txt
puts "worst_slack [format %.1f [worst_slack -max]]"
puts "tns [format %.1f [total_negative_slack -max]]"
puts "endpoints_failing [llength [find_timing_paths -path_delay max -slack_max 0 -group_path_count 100000 -endpoint_path_count 1]]"
proc first_slack {paths} {
  if {[llength \$paths] == 0} { return none }
  return [format %.1f [get_property [lindex \$paths 0] slack]]
}
puts "through_slack [first_slack [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] -path_delay max]]"

# Paths from the inputs to registers, then from registers to the outputs. Each time the
# other ports get a delay that leaves their paths far from critical.
set reference [lindex [concat [get_pins -hierarchical */CLK] [get_pins -hierarchical */clk_i] \\
  [get_pins -hierarchical */rclk]] 0]
set far -100000
set_output_delay -clock clk -max \$far -reference_pin \$reference [all_outputs]
puts "input_slack [first_slack [find_timing_paths -from [all_inputs -no_clocks] -path_delay max]]"
set_output_delay -clock clk -max [expr {0.30 * 2222}] -reference_pin \$reference [all_outputs]
set_input_delay -clock clk -max \$far -reference_pin \$reference [all_inputs -no_clocks]
puts "output_slack [first_slack [find_timing_paths -to [all_outputs] -path_delay max]]"
set_input_delay -clock clk -max [expr {0.30 * 2222}] -reference_pin \$reference [all_inputs -no_clocks]
EOF
  [ -z "${sta_model_out:-}" ] || echo "write_timing_model -library_name ${unit}_model $sta_model_out"
  cat << EOF
EOF
}

# one figure of the timing log, or an error
flow_field() {
  local value
  value=$(awk -v key="$1" '$1 == key { print $2 }' "$2")
  [[ $value =~ ^-?[0-9.]+$ ]] || { echo "flow.sh: no $1 in $2" >&2; return 1; }
  echo "$value"
}
