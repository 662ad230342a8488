rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_ram_1rw.sv
rtl/gct_seq.sv
rtl/gct_table_copy.sv
rtl/gct_const_regs.sv
rtl/gct_ctrl.sv
dv/tb/tb_const_bus.sv
rtl/gct_monitor_sum.sv
rtl/gct_monitor_counters.sv
rtl/gct_monitor_totals.sv
rtl/gct_readout.sv
rtl/gct_spy_capture.sv
rtl/gct_spy_send.sv
rtl/gct_spy.sv
rtl/gct_monitor.sv
dv/unit/ctrl_apb/ctrl_check_pkg.sv
dv/unit/ctrl_apb/ctrl_apb_master.sv
dv/unit/ctrl_apb/tb_ctrl_apb.sv
