# the mutant adds a compare past the last stored slot, whose results are written past the
# end of beats_stored and beats_new, which SystemVerilog ignores, so nothing it computes is
# kept. the proof takes gct_dup_row, the row that gct_dup builds for every region.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_dup_row.sv --top gct_dup_row

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_dup_row.sv --top gct_dup_row

[script]
hierarchy -top gct_dup_row
proc

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
