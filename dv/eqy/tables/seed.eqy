# the seeding cuts of both banks as passed to the engines, and the registered table writes.
# the five column copies are renamed to the array of the cuts.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_ram_1r1w.sv gold/gct_seed_calc.sv gold/gct_recip_table.sv gold/gct_seed_engine.sv gold/gct_seed.sv --top gct_seed --blackboxed-module gct_seed_engine

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_seed_calc.sv rtl/gct_recip_table.sv rtl/gct_seed_engine.sv rtl/gct_table_copy.sv rtl/gct_seed.sv --top gct_seed --blackboxed-module gct_seed_engine
hierarchy -top gct_seed
proc
flatten
cd gct_seed
rename cuts cuts_q
rename -hide w:u_pair_dphi.* w:u_pair_dz.* w:u_gap_base.* w:u_rinv_max.* w:u_z0_max.* w:pair_dphi w:pair_dz w:gap_base w:rinv_max w:z0_max
cd ..

[script]
hierarchy -top gct_seed
proc
flatten
cd gct_seed
select -set target w:cuts_q w:const_wr_q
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
