# the whole unit with the region lanes as black boxes

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_admit_lane.sv gold/gct_admit.sv --top gct_admit --blackboxed-module gct_admit_lane

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_table_copy.sv rtl/gct_admit_lane.sv rtl/gct_admit.sv --top gct_admit --blackboxed-module gct_admit_lane
hierarchy -top gct_admit
proc
flatten
cd gct_admit
rename u_quota.table_q quota_bank_q
rename -hide w:u_quota.* w:quota_table
cd ..

[script]
hierarchy -top gct_admit
proc
flatten
opt -full
wreduce
bmuxmap
simplemap
opt_clean

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
