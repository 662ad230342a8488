# the valid bits are cleared by every window start and loaded again in the data phase
# before the rows or the keep stage read them, so their reset value is never seen. the
# stored track fields are cut to free inputs, the valid bits and every row register
# loaded from them stay out of the match points, and the window and row control is
# amended into their partitions. abc pdr needs about 16 minutes for the partition of
# removed_q, which holds both rows, so make mutants, with its 15-minute limit, does
# not run this file.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_dup_row.sv gold/gct_dup.sv --top gct_dup

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_dup_row.sv rtl/gct_dup.sv --top gct_dup

[script]
hierarchy -top gct_dup
proc
flatten
cd gct_dup
expose -input w:order_q w:hit_q w:origin_q w:*.a_order_q w:*.a_hit_q w:*.a_origin_q
select -set target w:keep_q w:removed_count_q w:removed_q
delete @target %ci* %n
expose @target
cd ..
opt_clean

[match gct_dup]
gold-nomatch valid_q,row_removed,*.valid_i,*.a_valid_q,*.b_valid_q,*.beat,*.beat_q,*.u_row.removed_q,*.removed_o
gate-nomatch valid_q,row_removed,*.valid_i,*.a_valid_q,*.b_valid_q,*.beat,*.beat_q,*.u_row.removed_q,*.removed_o

[collect *]
join *

[partition gct_dup]
amend active_q,phase_q,compare_phase,data_phase,data_slot,pass_base,row_done,row_index
amend *.a_issue_q,*.b_issue_q,*.done_q,*.a_index_q,*.b_index_q,*.done_index_q,*.done_o,*.done_index_o,*.issue_i,*.index_i

[strategy pdr]
use sby
engine abc pdr
