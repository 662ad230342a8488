rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
dv/model/gct_model_pkg.sv
rtl/gct_admit_lane.sv
rtl/gct_table_copy.sv
rtl/gct_admit.sv
dv/tb/tb_const_bus.sv
dv/unit/admit/admit_bench.sv
dv/unit/admit_t11/tb_admit_t11.sv
