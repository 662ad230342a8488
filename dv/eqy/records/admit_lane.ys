# the admission lane of one region

read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_admit_lane.sv --top gct_admit_lane
hierarchy -top gct_admit_lane
proc
memory
flatten
async2sync
opt_clean
rename gct_admit_lane gold
design -stash gold

read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_admit_lane.sv --top gct_admit_lane
hierarchy -top gct_admit_lane
proc
memory
flatten
async2sync
opt_clean
rename gct_admit_lane gate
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
