# the mutant adds a comparator past the last track, whose result has nowhere to go. the
# proof takes gct_dup_row at its default size, which is the size gct_dup builds.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_dup_row.sv --top gct_dup_row

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_dup_row.sv --top gct_dup_row

[script]
hierarchy -top gct_dup_row
proc

[collect *]
join *

[strategy induction]
use sby
depth 3
