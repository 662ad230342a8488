# the mutant lets the sum tree of the grant counts add a region one past the last where
# r + 2^l equals the region count. with eight regions that never happens, so the proof
# covers the grant count outputs with the granted pass registers cut to free inputs.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_match_arb.sv --top gct_match_arb --unroll-limit=1000000

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_match_arb.sv --top gct_match_arb --unroll-limit=1000000

[script]
hierarchy -top gct_match_arb
proc
memory
cd gct_match_arb
expose -input w:granted_q w:commit
select -set target o:grants_o
delete @target %ci* %n
cd ..
opt_clean

[collect *]
join *

[strategy induction]
use sby
depth 3
