# the start and measurement tables and the values read from them, with the update stage and
# the rams as black boxes

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_kf_pkg.sv gold/gct_ram_1r1w.sv gold/gct_kf_delay.sv gold/gct_kf_predict.sv gold/gct_recip_table.sv gold/gct_kf_recip.sv gold/gct_kf_gain.sv gold/gct_kf_commit.sv gold/gct_kf_update.sv gold/gct_kf_lane.sv --top gct_kf_lane --blackboxed-module gct_kf_update --blackboxed-module gct_ram_1r1w

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_kf_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_kf_delay.sv rtl/gct_kf_predict.sv rtl/gct_recip_table.sv rtl/gct_kf_recip.sv rtl/gct_kf_gain.sv rtl/gct_kf_commit.sv rtl/gct_kf_update.sv rtl/gct_table_copy.sv rtl/gct_kf_lane.sv --top gct_kf_lane --blackboxed-module gct_kf_update --blackboxed-module gct_ram_1r1w
hierarchy -top gct_kf_lane
proc
flatten
cd gct_kf_lane
rename u_cov_init.table_q cov_init_bank_q
rename u_var_phi.table_q var_phi_bank_q
rename u_var_z.table_q var_z_bank_q
rename -hide w:u_cov_init.* w:u_var_phi.* w:u_var_z.* w:cov_init_table w:var_phi_table w:var_z_table
cd ..

[script]
hierarchy -top gct_kf_lane
proc
flatten
cd gct_kf_lane
select -set target w:cov_init_bank_q w:var_phi_bank_q w:var_z_bank_q w:cov_init w:var_phi_q w:var_z_q
delete @target %ci* %n
expose @target
cd ..
opt -full
wreduce
opt_clean

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
