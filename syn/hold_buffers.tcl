# Register-file inputs fed from ports need several hold buffers each, more than the
# stock cap of repair_timing (20 % of the instances) allows in a unit of few cells.
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper { args } {
  repair_timing_helper_stock {*}$args -max_buffer_percent 100
}
