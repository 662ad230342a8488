# admission and duplicate removal together, each a black box taken from the elaborated
# hierarchy, with the inputs of every black box compared as outputs

read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_table_copy.sv gold/gct_admit_lane.sv gold/gct_admit.sv gold/gct_dup_row.sv gold/gct_dup.sv gold/gct_dupr.sv --top gct_dupr --keep-hierarchy
hierarchy -top gct_dupr
blackbox gct_admit$*
blackbox gct_dup$*
proc
memory
flatten
expose -evert t:gct_admit$* t:gct_dup$*
async2sync
opt_clean
rename gct_dupr gold
design -stash gold

read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_table_copy.sv rtl/gct_admit_lane.sv rtl/gct_admit.sv rtl/gct_dup_row.sv rtl/gct_dup.sv rtl/gct_dupr.sv --top gct_dupr --keep-hierarchy
hierarchy -top gct_dupr
blackbox gct_admit$*
blackbox gct_dup$*
proc
memory
flatten
expose -evert t:gct_admit$* t:gct_dup$*
async2sync
opt_clean
rename gct_dupr gate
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
