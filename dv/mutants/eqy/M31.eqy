# the mutant casts the granted pass count to SeedIdxW - PassBitW + 1 bits, which is the
# width of the count itself, and the shift still takes the width of the assignment. the
# proof covers the truncation outputs, with the granted pass counts, the eligible seeds,
# the seed counts and the commit strobe cut to free inputs.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_match_arb.sv --top gct_match_arb --unroll-limit=1000000

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_match_arb.sv --top gct_match_arb --unroll-limit=1000000

[script]
hierarchy -top gct_match_arb
proc
memory
cd gct_match_arb
expose -input w:granted_q w:eligible_q w:count_q w:commit
select -set target o:trunc_o
delete @target %ci* %n
cd ..
opt_clean

[collect *]
join *

[strategy induction]
use sby
depth 3
