# the mutant adds a pass past the last parameter, whose column entries have nowhere to go,
# so the proof covers the column registers written by the changed loop, with the product
# registers that feed it cut to free inputs.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_kf_pkg.sv gold/gct_kf_cols5.sv --top gct_kf_cols5 --no-implicit-memories

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_kf_pkg.sv rtl/gct_kf_cols5.sv --top gct_kf_cols5 --no-implicit-memories

[script]
hierarchy -top gct_kf_cols5
proc
cd gct_kf_cols5
expose -input w:col0_r_q w:col2_r_q w:col4_g_q w:col1_q w:col3_q
select -set target w:c1_q w:c2_q
delete @target %ci* %n
expose @target
cd ..
opt_clean

[collect *]
join *

[strategy induction]
use sby
depth 3
