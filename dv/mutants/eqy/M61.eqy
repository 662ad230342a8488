# the mutant adds a loop pass that loads the read registers of a grant port past the last,
# which is ignored. the proof covers the read registers, brought out as outputs, and the
# engines are black boxes.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_ram_1r1w.sv gold/gct_recip_table.sv gold/gct_table_copy.sv gold/gct_seed_calc.sv gold/gct_seed_engine.sv gold/gct_seed.sv --top gct_seed --blackboxed-module gct_seed_engine --no-implicit-memories

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_recip_table.sv rtl/gct_table_copy.sv rtl/gct_seed_calc.sv rtl/gct_seed_engine.sv rtl/gct_seed.sv --top gct_seed --blackboxed-module gct_seed_engine --no-implicit-memories

[script]
hierarchy -top gct_seed
proc
cd gct_seed
select -set target w:read_engine_q* w:read_page_q* w:read_index_q*
delete @target %ci* %n
expose @target
cd ..
opt_clean

[collect *]
join *

[strategy induction]
use sby
depth 3
