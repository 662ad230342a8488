rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
dv/model/gct_model_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_match_lane.sv
rtl/gct_match_engine.sv
rtl/gct_match_proj.sv
rtl/gct_match_array.sv
rtl/gct_cand_buf.sv
rtl/gct_match_arb.sv
rtl/gct_table_copy.sv
rtl/gct_match.sv
dv/tb/tb_const_bus.sv
dv/unit/match/match_ref_pkg.sv
dv/unit/match/match_bench.sv
dv/unit/match_t11/tb_match_t11.sv
