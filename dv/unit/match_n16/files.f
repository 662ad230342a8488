rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_match_lane.sv
rtl/gct_match_engine.sv
rtl/gct_match_proj.sv
rtl/gct_match_array.sv
rtl/gct_cand_buf.sv
dv/unit/match/match_ref_pkg.sv
dv/unit/match/match_pulse_bench.sv
dv/unit/match_n16/tb_match_n16.sv
