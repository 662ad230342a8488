# the formatter with its stages and the output buffer as black boxes taken from the
# elaborated hierarchy, with the inputs of every black box compared as outputs

read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_ram_1r1w.sv gold/gct_table_copy.sv gold/gct_format_load.sv gold/gct_format_rank_row.sv gold/gct_format_rank.sv gold/gct_format_wr.sv gold/gct_format_emit.sv gold/gct_format.sv --top gct_format --keep-hierarchy
hierarchy -top gct_format
blackbox gct_format_*
blackbox gct_ram_1r1w*
proc
memory
flatten
expose -evert t:gct_format_* t:gct_ram_1r1w*
async2sync
opt_clean
rename gct_format gold
design -stash gold

read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_table_copy.sv rtl/gct_format_load.sv rtl/gct_format_rank_row.sv rtl/gct_format_rank.sv rtl/gct_format_wr.sv rtl/gct_format_emit.sv rtl/gct_format.sv --top gct_format --keep-hierarchy
hierarchy -top gct_format
blackbox gct_format_*
blackbox gct_ram_1r1w*
proc
memory
flatten
expose -evert t:gct_format_* t:gct_ram_1r1w*
async2sync
opt_clean
rename gct_format gate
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
