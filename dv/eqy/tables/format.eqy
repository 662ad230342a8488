# the cap and quality tables, the caps as read and the quality inputs of the load stage

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_ram_1r1w.sv gold/gct_format_load.sv gold/gct_format_rank_row.sv gold/gct_format_rank.sv gold/gct_format_wr.sv gold/gct_format_emit.sv gold/gct_format.sv --top gct_format

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_format_load.sv rtl/gct_format_rank_row.sv rtl/gct_format_rank.sv rtl/gct_format_wr.sv rtl/gct_format_emit.sv rtl/gct_table_copy.sv rtl/gct_format.sv --top gct_format
hierarchy -top gct_format
proc
flatten
cd gct_format
rename u_cap.table_q cap_bank_q
rename u_chi2_tight.table_q chi2_tight_bank_q
rename u_chi2_loose.table_q chi2_loose_bank_q
rename u_hits.table_q hits_bank_q
rename -hide w:u_cap.* w:u_chi2_tight.* w:u_chi2_loose.* w:u_hits.* w:cap_table w:chi2_tight w:chi2_loose w:hits
cd ..

[script]
hierarchy -top gct_format
proc
flatten
cd gct_format
select -set target w:cap_bank_q w:chi2_tight_bank_q w:chi2_loose_bank_q w:hits_bank_q w:cap w:u_load.q_chi2_tight_i w:u_load.q_chi2_loose_i w:u_load.q_hits_i
delete @target %ci* %n
expose @target
cd ..
opt -full
wreduce
bmuxmap
simplemap
opt_clean

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
