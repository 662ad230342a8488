# the mutant changes granted_now, which only the wait counter of the assertion
# granted_within_round reads. that checker is left out of the product, so the proof reads
# both copies without it and compares every output of the arbiter.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_match_arb.sv --top gct_match_arb --unroll-limit=1000000

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_match_arb.sv --top gct_match_arb --unroll-limit=1000000

[script]
hierarchy -top gct_match_arb
proc
memory
opt_clean

[collect *]
join *

[strategy induction]
use sby
depth 3
