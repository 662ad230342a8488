# the cast to the width of the quadratic form drops exactly the top bits in which a logical
# and an arithmetic shift differ, so the proof covers the quadratic form register, with the
# half products that feed it cut to free inputs.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_kf_pkg.sv gold/gct_kf_commit.sv --top gct_kf_commit

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_kf_pkg.sv rtl/gct_kf_commit.sv --top gct_kf_commit

[script]
hierarchy -top gct_kf_commit
proc
cd gct_kf_commit
expose -input w:pq_hi_q w:pq_lo_q
select -set target w:q_q
delete @target %ci* %n
expose @target
cd ..
opt_clean

[collect *]
join *

[strategy induction]
use sby
depth 3
