# 450 MHz, in the platform's time unit (ps)
set clock_period 2222
# A sub-module laid out without its parent takes its inputs straight from registers
# of the parent, so syn/Makefile may give it a smaller share of the period.
set input_share 0.30
if { [info exists ::env(INPUT_MAX_SHARE)] && $::env(INPUT_MAX_SHARE) ne "" } {
  set input_share $::env(INPUT_MAX_SHARE)
}
set input_max [expr {$input_share * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
# fastest clock-to-output at BC, DFFHQNx1 driving one flop input
set input_min 29.8
# largest hold time at BC of the flops that synthesis maps to (DFFASRHQNx1)
set output_min -10.0

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
# both ends of a hold check see the same edge, so no jitter is added, only a
# margin for skew after extraction
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port delays are taken from the clock pin of one register of the unit. The
# neighbouring unit sits on the same balanced clock tree, so after clock tree
# synthesis both ends of a port path see the insertion delay.
# A module timed with its submodules as timing models, or built of register files only,
# may have no flop of its own, and then a model's or a register file's clock pin stands in.
set reference [lindex [concat [get_pins -hierarchical */CLK] [get_pins -hierarchical */clk_i] \
  [get_pins -hierarchical */rclk]] 0]

# the reset is released through the synchronizer, so only its data pins are timed
# A timing run may set data_inputs beforehand and give the other inputs delays of its own.
if { ![info exists data_inputs] } {
  set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
}
if { [llength $data_inputs] > 0 } {
  set_input_delay -clock clk -max $input_max -reference_pin $reference $data_inputs
  set_input_delay -clock clk -min $input_min -reference_pin $reference $data_inputs
}
set_output_delay -clock clk -max $output_max -reference_pin $reference [all_outputs]
set_output_delay -clock clk -min $output_min -reference_pin $reference [all_outputs]
