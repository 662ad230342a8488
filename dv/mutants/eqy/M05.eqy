# the mutant changes only the data of the first write word after reset, whose enable is
# low. the stub memory stores a bank word only while its enable is high, so the proof
# compares the words through gct_router_mem_stored, which zeroes a word with its enable
# low. the pick and write registers stay out of the match points, the enable register is
# amended into their partition so that its reset value is seen, and the rank and count
# registers upstream are cut to free inputs.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_router_mem.sv dv/mutants/eqy/gct_router_mem_stored.sv --top gct_router_mem_stored

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_router_mem.sv dv/mutants/eqy/gct_router_mem_stored.sv --top gct_router_mem_stored

[script]
hierarchy -top gct_router_mem_stored
proc
flatten
cd gct_router_mem_stored
expose -input w:u_mem.ranked_q w:u_mem.taken_q w:u_mem.taken_total_q w:u_mem.count_q w:u_mem.lower_q w:u_mem.upper_q
select -set target o:wr_o
delete @target %ci* %n
cd ..
opt_clean

[match gct_router_mem_stored]
gold-nomatch u_mem.pick_q,u_mem.wr_q,u_mem.wr_d,u_mem.wr_o,wr
gate-nomatch u_mem.pick_q,u_mem.wr_q,u_mem.wr_d,u_mem.wr_o,wr

[collect *]
join *

[partition gct_router_mem_stored]
amend u_mem.enable_q

[strategy pdr]
use sby
engine abc pdr
