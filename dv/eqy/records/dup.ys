# duplicate removal with the rows as black boxes, whose inputs are compared as outputs

read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_dup_row.sv gold/gct_dup.sv --top gct_dup --blackboxed-module gct_dup_row
hierarchy -top gct_dup
proc
memory
flatten
expose -evert t:gct_dup_row
async2sync
opt_clean
rename gct_dup gold
design -stash gold

read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_dup_row.sv rtl/gct_dup.sv --top gct_dup --blackboxed-module gct_dup_row
hierarchy -top gct_dup
proc
memory
flatten
expose -evert t:gct_dup_row
async2sync
opt_clean
rename gct_dup gate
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
