# the valid bits of a row are read only by its pair compares, whose results are taken only in
# the data phase, and by the keep stage. a window start clears them and the data phase loads
# every slot before it is compared or kept, so their reset value is never seen. the proof
# takes gct_dup with one region, because every row is built alike and reads only its own
# lane. the stored and arriving track fields are cut to free inputs, and the window control,
# the load and clear of the row and every row register loaded from the valid bits stay out
# of the match points, so that the keep masks and removed counts are proved from reset.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_dup_row.sv gold/gct_dup.sv --top gct_dup -G NumRegions=1

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_dup_row.sv rtl/gct_dup.sv --top gct_dup -G NumRegions=1

[script]
hierarchy -top gct_dup
proc
flatten
cd gct_dup
expose -input w:*.order_q w:*.hit_q w:*.origin_q w:*.new_order_q w:*.new_hit_q w:*.new_origin_q w:*.new_valid_q w:*.new_slot_q w:*.pair_slot_q
cd ..
opt_clean

[match gct_dup]
gold-nomatch *.load_i,*.slot_i,*.clear_i,active_q,phase_q,data_phase,data_slot,row_valid,row_removed,row_neighbour_removed,removed,*.valid_q,*.valid_o,*.removed_q,*.removed_o,*.neighbour_removed_q,*.neighbour_removed_o,*.beats_stored,*.beats_new,*.beats_stored_q,*.beats_new_q,*.new_load_q,*.pair_load_q,*.pair,*.neighbour_i,*.new_neighbour_q,*.pair_neighbour_q
gate-nomatch *.load_i,*.slot_i,*.clear_i,active_q,phase_q,data_phase,data_slot,row_valid,row_removed,row_neighbour_removed,removed,*.valid_q,*.valid_o,*.removed_q,*.removed_o,*.neighbour_removed_q,*.neighbour_removed_o,*.beats_stored,*.beats_new,*.beats_stored_q,*.beats_new_q,*.new_load_q,*.pair_load_q,*.pair,*.neighbour_i,*.new_neighbour_q,*.pair_neighbour_q

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
