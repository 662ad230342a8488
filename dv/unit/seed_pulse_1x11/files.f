rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_recip_table.sv
rtl/gct_seed_calc.sv
rtl/gct_seed_engine.sv
rtl/gct_seed_triplet_calc.sv
rtl/gct_seed_triplet.sv
rtl/gct_table_copy.sv
rtl/gct_seed.sv
dv/unit/seed_triplet/seed_triplet_ref_pkg.sv
dv/unit/seed_triplet/seed_pulse_trip_bench.sv
dv/unit/seed_pulse_1x11/tb_seed_pulse_1x11.sv
