rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_admit_lane.sv
rtl/gct_table_copy.sv
rtl/gct_admit.sv
dv/tb/tb_const_bus.sv
rtl/gct_dup_row.sv
rtl/gct_dup.sv
rtl/gct_dupr.sv
dv/unit/dupr_n8/tb_dupr_pulse.sv
dv/unit/dupr_n1/tb_dupr_n1.sv
