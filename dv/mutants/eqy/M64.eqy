# the done projection bits reach the candidate bus of the engine array only with the
# done flag high, and done follows the last row of a pass by two cycles, after the bits
# have loaded. gct_match_engine_built masks the results with done as the array bus does,
# and asserts reset in the first cycle. the projection bits stay out of the match points
# and the done flag and its two stages before it are amended into the partitions that
# read them, so the proof follows them from reset. the lane results and the seed stubs
# are cut to free inputs.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_match_lane.sv gold/gct_match_engine.sv dv/mutants/eqy/gct_match_engine_built.sv --top gct_match_engine_built

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_match_lane.sv rtl/gct_match_engine.sv dv/mutants/eqy/gct_match_engine_built.sv --top gct_match_engine_built

[script]
hierarchy -top gct_match_engine_built
proc
flatten
cd gct_match_engine_built
expose -input w:u_engine.best_valid w:u_engine.best_stub w:u_engine.seed_stub_q
select -set target o:*
delete @target %ci* %n
cd ..
opt_clean

[match gct_match_engine_built]
gold-nomatch started_q,u_engine.rst_ni,u_engine.done_proj_q,u_engine.done_cand_o,done_cand
gate-nomatch started_q,u_engine.rst_ni,u_engine.done_proj_q,u_engine.done_cand_o,done_cand

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr

[partition gct_match_engine_built]
amend u_engine.done_q
amend u_engine.y_last_q
amend u_engine.y_valid_q
amend done_o
amend done
amend u_engine.done_o
