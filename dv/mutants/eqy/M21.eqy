# at equality the clamp and the plain cut return the same bound, so the proof covers the
# registers of the Newton step, with the divisor and the table seed that enter it cut to
# free inputs.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_kf_pkg.sv gold/gct_ram_1r1w.sv gold/gct_recip_table.sv gold/gct_kf_delay.sv gold/gct_kf_recip.sv --top gct_kf_recip --blackboxed-module gct_ram_1r1w

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_kf_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_recip_table.sv rtl/gct_kf_delay.sv rtl/gct_kf_recip.sv --top gct_kf_recip --blackboxed-module gct_ram_1r1w

[script]
hierarchy -top gct_kf_recip
proc
cd gct_kf_recip
expose -input w:d10_q w:y0_10_q
select -set target w:t_prod_q w:u_q w:yu_q w:y1_q
delete @target %ci* %n
expose @target
cd ..
opt_clean

[collect *]
join *

[strategy induction]
use sby
depth 3
