rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_seed_calc.sv
rtl/gct_seed_engine.sv
