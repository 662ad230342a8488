rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_monitor_sum.sv
rtl/gct_monitor_counters.sv
rtl/gct_monitor_totals.sv
rtl/gct_readout.sv
rtl/gct_spy_capture.sv
rtl/gct_spy_send.sv
rtl/gct_spy.sv
rtl/gct_monitor.sv
dv/unit/monitor/tb_monitor.sv
