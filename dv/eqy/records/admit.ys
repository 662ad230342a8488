# the admission unit with its region lanes as black boxes, taken from the elaborated
# hierarchy because a module with a type parameter cannot be read as a black box. The
# inputs of every black box are compared as outputs.

read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_table_copy.sv gold/gct_admit_lane.sv gold/gct_admit.sv --top gct_admit --keep-hierarchy
hierarchy -top gct_admit
blackbox gct_admit_lane*
proc
memory
flatten
expose -evert t:gct_admit_lane$*
async2sync
opt_clean
rename gct_admit gold
design -stash gold

read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_table_copy.sv rtl/gct_admit_lane.sv rtl/gct_admit.sv --top gct_admit --keep-hierarchy
hierarchy -top gct_admit
blackbox gct_admit_lane*
proc
memory
flatten
expose -evert t:gct_admit_lane$*
async2sync
opt_clean
rename gct_admit gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
design -copy-from gold A:blackbox
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_simple -seq 2
equiv_induct
equiv_status -assert
