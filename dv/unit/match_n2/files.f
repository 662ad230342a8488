rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
dv/model/gct_model_pkg.sv
rtl/gct_match_lane.sv
rtl/gct_match_engine.sv
rtl/gct_match_proj.sv
rtl/gct_match_array.sv
dv/unit/match/match_ref_pkg.sv
dv/unit/match/match_pulse_bench.sv
dv/unit/match_n2/tb_match_n2.sv
