-Idv/formal
rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
dv/model/gct_model_pkg.sv
rtl/gct_match_arb.sv
dv/formal/gct_match_arb_check.sv
dv/formal/gct_match_arb_bind.sv
dv/unit/arb/arb_bench.sv
dv/unit/arb_t11/tb_arb_t11.sv
