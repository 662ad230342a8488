# the whole-round shares keep their start value only when no round fits in the match passes,
# and then the weight check holds, from the same weight sum and in the same cycle. the shares
# and the weight check stay out of the match points, so that one partition holds both. the
# weight sum, the weights and the other check flags of the shadow bank and the swap state are
# cut to free inputs, and the ram is a black box.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_ram_1rw.sv gold/gct_table_copy.sv gold/gct_const_regs.sv --top gct_const_regs --blackboxed-module gct_ram_1rw

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_ram_1rw.sv rtl/gct_table_copy.sv rtl/gct_const_regs.sv --top gct_const_regs --blackboxed-module gct_ram_1rw

[script]
hierarchy -top gct_const_regs
proc
memory
cd gct_const_regs
expose -input w:weight_sum_q w:weight_zero_q w:weight_q w:fit_over_q w:cap_over_q w:pending_q w:age_q
select -set target o:check_code_o o:swap_refused_o
delete @target %ci* %n
cd ..
opt_clean

[match gct_const_regs]
gold-nomatch g_share.*,weight_over_q,share_over,check,refuse
gate-nomatch g_share.*,weight_over_q,share_over,check,refuse

[collect *]
join *

[strategy induction]
use sby
depth 3
