# the mutant adds reset writes past the end of the twelve totals rings, so the proof
# covers the registers of those rings, with the sum tree outputs cut to free inputs.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_monitor_sum.sv gold/gct_monitor_totals.sv --top gct_monitor_totals

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_monitor_sum.sv rtl/gct_monitor_totals.sv --top gct_monitor_totals

[script]
hierarchy -top gct_monitor_totals
proc
cd gct_monitor_totals
expose -input w:u_*_sum.sum_o
select -set target w:tag_q w:link_err_q w:port_q w:budget_q w:pair_q w:sbuf_q w:match_q w:guest_q w:merge_q w:fit_q w:dup_q w:unrouted_q
delete @target %ci* %n
expose @target
cd ..
opt_clean

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
