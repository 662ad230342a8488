# the tables, the event constants loaded from them and the quotas and weights passed to the
# arbiter, with the arbiter, match array and candidate buffer as black boxes

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_ram_1r1w.sv gold/gct_ram_1rw.sv gold/gct_cand_buf.sv gold/gct_match_arb.sv gold/gct_match_array.sv gold/gct_match_engine.sv gold/gct_match_lane.sv gold/gct_match_proj.sv gold/gct_match.sv --top gct_match --blackboxed-module gct_match_arb --blackboxed-module gct_match_array --blackboxed-module gct_cand_buf

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_ram_1rw.sv rtl/gct_cand_buf.sv rtl/gct_match_arb.sv rtl/gct_match_array.sv rtl/gct_match_engine.sv rtl/gct_match_lane.sv rtl/gct_match_proj.sv rtl/gct_table_copy.sv rtl/gct_match.sv --top gct_match --blackboxed-module gct_match_arb --blackboxed-module gct_match_array --blackboxed-module gct_cand_buf
hierarchy -top gct_match
proc
flatten
cd gct_match
rename u_radius.table_q radius_bank_q
rename u_min_layers.table_q min_layers_bank_q
rename u_win_phi.table_q win_phi_bank_q
rename u_win_z.table_q win_z_bank_q
rename u_quota.table_q quota_bank_q
rename u_weight.table_q weight_bank_q
rename -hide w:u_radius.* w:u_min_layers.* w:u_win_phi.* w:u_win_z.* w:u_quota.* w:u_weight.* w:radius_table w:win_phi_table w:win_z_table w:quota_table w:weight_table w:min_layers
cd ..

[script]
hierarchy -top gct_match
proc
flatten
cd gct_match
select -set target w:radius_bank_q w:min_layers_bank_q w:win_phi_bank_q w:win_z_bank_q w:quota_bank_q w:weight_bank_q w:min_layers_q w:radius_q w:win_phi_q w:win_z_q w:quota w:weight
delete @target %ci* %n
expose @target
cd ..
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
