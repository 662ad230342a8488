rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
dv/model/gct_model_pkg.sv
-f dv/tb/tb_files.f
dv/tb/tb_standin_gct_top.sv
