# the mutant changes only which branch of the output cut each gct_monitor_sum instance
# elaborates, so the proof covers the sum outputs of every instance at the sizes the
# totals use, with the final sum registers cut to free inputs.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_monitor_sum.sv gold/gct_monitor_totals.sv --top gct_monitor_totals

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_monitor_sum.sv rtl/gct_monitor_totals.sv --top gct_monitor_totals

[script]
hierarchy -top gct_monitor_totals
proc
cd gct_monitor_totals
expose -input w:u_*_sum.total_q
select -set target w:u_*_sum.sum_o
delete @target %ci* %n
expose @target
cd ..
opt_clean

[collect *]
join *

[strategy induction]
use sby
depth 3
