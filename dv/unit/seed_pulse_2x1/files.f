rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
dv/model/gct_model_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_recip_table.sv
rtl/gct_seed_calc.sv
rtl/gct_seed_engine.sv
rtl/gct_table_copy.sv
rtl/gct_seed.sv
dv/tb/tb_const_bus.sv
dv/unit/seed/seed_tb_pkg.sv
dv/unit/seed/seed_pulse_bench.sv
dv/unit/seed_pulse_2x1/tb_seed_pulse_2x1.sv
