rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_match_arb.sv
dv/unit/arb/arb_bench.sv
dv/unit/arb_t11/tb_arb_t11.sv
