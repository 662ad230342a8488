# the mutant adds a gain term past the last parameter, which has nowhere to go, so the
# proof covers the gain and w registers written by the changed block, with the term
# registers that feed it cut to free inputs.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_kf_pkg.sv gold/gct_kf_delay.sv gold/gct_kf_gain.sv --top gct_kf_gain

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_kf_pkg.sv rtl/gct_kf_delay.sv rtl/gct_kf_gain.sv --top gct_kf_gain

[script]
hierarchy -top gct_kf_gain
proc
cd gct_kf_gain
expose -input w:tk_q w:tw_q
select -set target w:k1_q w:k2_q w:w1_q w:w2_q
delete @target %ci* %n
expose @target
cd ..
opt_clean

[collect *]
join *

[strategy induction]
use sby
depth 3
