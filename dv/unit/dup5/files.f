rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_dup_row.sv
rtl/gct_dup.sv
dv/unit/dup/tb_dup.sv
dv/unit/dup5/tb_dup5.sv
