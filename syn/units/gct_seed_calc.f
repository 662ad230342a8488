rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_seed_calc.sv
