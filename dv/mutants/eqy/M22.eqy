# the live flag of the ring entry is overwritten in the next stage before anything reads
# it. the entry and its register stay out of the match points, so the proof covers every
# register loaded from the entry. the thread trackers and the read outputs of the table
# copies are cut to free inputs, the update unit and the RAMs are black boxes, and the bank
# multiplexers are mapped to single bits so that unread bits drop out.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_kf_pkg.sv gold/gct_ram_1r1w.sv gold/gct_kf_delay.sv gold/gct_kf_predict.sv gold/gct_recip_table.sv gold/gct_kf_recip.sv gold/gct_kf_gain.sv gold/gct_kf_commit.sv gold/gct_kf_update.sv gold/gct_table_copy.sv gold/gct_kf_lane.sv --top gct_kf_lane --blackboxed-module gct_kf_update --blackboxed-module gct_ram_1r1w

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_kf_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_kf_delay.sv rtl/gct_kf_predict.sv rtl/gct_recip_table.sv rtl/gct_kf_recip.sv rtl/gct_kf_gain.sv rtl/gct_kf_commit.sv rtl/gct_kf_update.sv rtl/gct_table_copy.sv rtl/gct_kf_lane.sv --top gct_kf_lane --blackboxed-module gct_kf_update --blackboxed-module gct_ram_1r1w

[script]
hierarchy -top gct_kf_lane
proc
cd gct_kf_lane
expose -input w:tracker_q w:pos_q w:cov_init_table w:var_phi_table w:var_z_table
select -set target w:ctl_q w:ctx_q w:hit_q w:r_q w:m1_q w:m2_q w:var_phi_q w:var_z_q
delete @target %ci* %n
expose @target
cd ..
bmuxmap
simplemap
opt_clean

[match gct_kf_lane]
gold-nomatch entry_d,entry_q
gate-nomatch entry_d,entry_q

[collect *]
join *

[strategy induction]
use sby
depth 3
