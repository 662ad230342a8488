rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_seed_calc.sv
rtl/gct_seed_engine.sv
rtl/gct_seed.sv
dv/unit/seed/seed_tb_pkg.sv
dv/unit/seed/seed_bench.sv
dv/unit/seed/tb_seed.sv
