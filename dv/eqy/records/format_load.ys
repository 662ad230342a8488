# the track load of the formatter with the staging rams as black boxes, whose inputs are
# compared as outputs

read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_ram_1r1w.sv gold/gct_format_load.sv --top gct_format_load --blackboxed-module gct_ram_1r1w
hierarchy -top gct_format_load
proc
memory
flatten
expose -evert t:gct_ram_1r1w
async2sync
opt_clean
rename gct_format_load gold
design -stash gold

read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_format_load.sv --top gct_format_load --blackboxed-module gct_ram_1r1w
hierarchy -top gct_format_load
proc
memory
flatten
expose -evert t:gct_ram_1r1w
async2sync
opt_clean
rename gct_format_load gate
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
