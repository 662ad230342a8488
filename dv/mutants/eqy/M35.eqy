# the pass field of a write port is read by the candidate buffer only with the write
# valid high, and every write loads the field first. gct_match_array_written masks the
# fields with the valid, asserts reset in the first cycle and cuts the result buses of
# the engines to free inputs. the pass register stays out of the match points and the
# valid register is amended into the partitions that read it, so the proof follows both
# from reset. the candidate words have no reset and load with the same enable as the
# fields, so they are left out of the outputs compared.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_match_lane.sv gold/gct_match_engine.sv gold/gct_match_proj.sv gold/gct_match_array.sv dv/mutants/eqy/gct_match_array_written.sv --top gct_match_array_written --blackboxed-module gct_match_engine --blackboxed-module gct_match_proj

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_match_lane.sv rtl/gct_match_engine.sv rtl/gct_match_proj.sv rtl/gct_match_array.sv dv/mutants/eqy/gct_match_array_written.sv --top gct_match_array_written --blackboxed-module gct_match_engine --blackboxed-module gct_match_proj

[script]
hierarchy -top gct_match_array_written
proc
flatten
cd gct_match_array_written
expose -input w:u_array.g_bus[*].*_d
select -set target o:wr_valid_o o:wr_page_o o:wr_region_o o:wr_stype_o o:wr_pass_o o:wr_seeds_o
delete @target %ci* %n
cd ..
opt_clean

[match gct_match_array_written]
gold-nomatch started_q,u_array.rst_ni,u_array.wr_pass_o,wr_pass
gate-nomatch started_q,u_array.rst_ni,u_array.wr_pass_o,wr_pass

[collect *]
join *

[partition gct_match_array_written]
amend u_array.wr_valid_o
amend wr_valid_o
amend wr_valid

[strategy pdr]
use sby
engine abc pdr
