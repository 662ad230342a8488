# the first-stage valid bit is read only by the assertion radius_normalized, which the
# product leaves out, so the proof keeps it out of the match points and compares the slope
# output and every other register. the fit reciprocal table is a black box, because its
# bank and index inputs are compared as they leave the module.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_kf_pkg.sv gold/gct_ram_1r1w.sv gold/gct_recip_table.sv gold/gct_kf_slope.sv --top gct_kf_slope --blackboxed-module gct_recip_table

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_kf_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_recip_table.sv rtl/gct_kf_slope.sv --top gct_kf_slope --blackboxed-module gct_recip_table

[script]
hierarchy -top gct_kf_slope
proc
opt_clean

[match gct_kf_slope]
gold-nomatch valid1_q
gate-nomatch valid1_q

[collect *]
join *

[strategy induction]
use sby
depth 3
