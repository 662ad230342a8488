rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_admit_lane.sv
rtl/gct_admit.sv
dv/unit/admit/tb_admit.sv
