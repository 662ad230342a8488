# the default outer layer is kept only when the pass register holds a type that is not
# built. the arbiter grants built types only, so gct_match_engine_built loads the engine
# through a 3-bit type, which holds the types 0 to 7 of the prompt build. reset is
# asserted in the first cycle and the type register stays out of the match points, so the
# proof follows it from reset. the lane results and the seed stubs are cut to free inputs.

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
gold-nomatch started_q,u_engine.rst_ni,u_engine.stype_q
gate-nomatch started_q,u_engine.rst_ni,u_engine.stype_q

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
