# the four-parameter lane, with its update and the rams as black boxes whose inputs are
# compared as outputs

read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_kf_pkg.sv gold/gct_ram_1r1w.sv gold/gct_kf_delay.sv gold/gct_kf_predict.sv gold/gct_recip_table.sv gold/gct_kf_recip.sv gold/gct_kf_gain.sv gold/gct_kf_commit.sv gold/gct_kf_update.sv gold/gct_table_copy.sv gold/gct_kf_lane.sv --top gct_kf_lane --blackboxed-module gct_kf_update --blackboxed-module gct_ram_1r1w
hierarchy -top gct_kf_lane
proc
memory
flatten
expose -evert t:gct_kf_update t:gct_ram_1r1w
async2sync
opt_clean
rename gct_kf_lane gold
design -stash gold

read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_kf_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_kf_delay.sv rtl/gct_kf_predict.sv rtl/gct_recip_table.sv rtl/gct_kf_recip.sv rtl/gct_kf_gain.sv rtl/gct_kf_commit.sv rtl/gct_kf_update.sv rtl/gct_kf_slope.sv rtl/gct_kf_asin.sv rtl/gct_kf_residual5.sv rtl/gct_kf_cols5.sv rtl/gct_kf_update5.sv rtl/gct_table_copy.sv rtl/gct_kf_lane.sv --top gct_kf_lane --blackboxed-module gct_kf_update --blackboxed-module gct_ram_1r1w
hierarchy -top gct_kf_lane
proc
memory
flatten
expose -evert t:gct_kf_update t:gct_ram_1r1w
async2sync
opt_clean
rename gct_kf_lane gate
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
