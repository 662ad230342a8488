rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_recip_table.sv
rtl/gct_seed_calc.sv
rtl/gct_seed_engine.sv
rtl/gct_seed_triplet_calc.sv
rtl/gct_seed_triplet.sv
dv/unit/seed_triplet/seed_triplet_ref_pkg.sv
dv/unit/seed_triplet/tb_seed_triplet.sv
