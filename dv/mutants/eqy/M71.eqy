# the pair result registers load at every edge, and while reset is asserted every stored
# valid bit is low, so the results loaded in reset hold no pair and the extra pair load at
# the end of reset sets no removed flag. each proof step has one clock edge, so a reset
# spans at least one edge, as the reset synchronizer of the block ensures. the load flag,
# the pair results and the valid bits stay out of the match points, so the removed flags
# are proved from reset, and valid_o is amended into their partition.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_dup_row.sv --top gct_dup_row

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_dup_row.sv --top gct_dup_row

[script]
hierarchy -top gct_dup_row
proc

[match gct_dup_row]
gold-nomatch pair_load_q,beats_stored_q,beats_new_q,beats_stored,beats_new,valid_q
gate-nomatch pair_load_q,beats_stored_q,beats_new_q,beats_stored,beats_new,valid_q

[collect *]
join *

[partition gct_dup_row]
amend valid_o

[strategy induction]
use sby
depth 2
