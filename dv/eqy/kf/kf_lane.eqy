# the four-parameter lane against the lane of an earlier commit, with the rams as black boxes

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_kf_pkg.sv gold/gct_ram_1r1w.sv gold/gct_kf_delay.sv gold/gct_kf_predict.sv gold/gct_recip_table.sv gold/gct_kf_recip.sv gold/gct_kf_gain.sv gold/gct_kf_commit.sv gold/gct_kf_update.sv gold/gct_table_copy.sv gold/gct_kf_lane.sv --top gct_kf_lane --blackboxed-module gct_ram_1r1w
hierarchy -top gct_kf_lane
proc
flatten

[gate]
read_slang -D SYNTHESIS -I rtl -f rtl/gct_kf.f --top gct_kf_lane --blackboxed-module gct_ram_1r1w
hierarchy -top gct_kf_lane
proc
cd gct_kf_lane
rename g_update.u_update u_update
cd ..
flatten

[script]
opt -full
wreduce
opt_clean

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
