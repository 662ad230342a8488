# the control unit with its read-back ram as a black box. the masked write data are left
# out of the match points, so that the check tables see them derived from the apb data.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_ram_1rw.sv gold/gct_const_regs.sv --top gct_const_regs --blackboxed-module gct_ram_1rw

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_ram_1rw.sv rtl/gct_table_copy.sv rtl/gct_const_regs.sv --top gct_const_regs --blackboxed-module gct_ram_1rw
hierarchy -top gct_const_regs
proc
flatten
cd gct_const_regs
rename u_fit_quota.table_q fit_quota_q
rename u_weight.table_q weight_bank_q
rename u_region_cap.table_q region_cap_q
rename -hide w:u_fit_quota.* w:u_weight.* w:u_region_cap.* w:table_wr
cd ..

[script]
hierarchy -top gct_const_regs
proc
flatten
cd gct_const_regs
select -set target w:fit_quota_q w:weight_bank_q w:region_cap_q w:shadow_fit_quota w:shadow_weight w:shadow_region_cap w:const_wr_q
delete @target %ci* %n
expose @target
cd ..
opt -full
wreduce
bmuxmap
simplemap
opt_clean

[match gct_const_regs]
gold-nomatch wdata
gate-nomatch wdata

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
