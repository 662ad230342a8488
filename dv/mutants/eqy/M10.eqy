# the mutant adds reset writes to a seed count page past the last, which are ignored. the
# proof covers the count registers of both pages, brought out as outputs, with the write
# strobes and indices of the engines cut to free inputs. the page multiplexers are mapped to
# single bits, because at full width their conversion to gates takes most of the run.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_ram_1r1w.sv gold/gct_recip_table.sv gold/gct_table_copy.sv gold/gct_seed_calc.sv gold/gct_seed_engine.sv gold/gct_seed.sv --top gct_seed --blackboxed-module gct_seed_engine --no-implicit-memories

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_recip_table.sv rtl/gct_table_copy.sv rtl/gct_seed_calc.sv rtl/gct_seed_engine.sv rtl/gct_seed.sv --top gct_seed --blackboxed-module gct_seed_engine --no-implicit-memories

[script]
hierarchy -top gct_seed
proc
cd gct_seed
expose -input w:wr_valid w:wr_index
select -set target w:count_q*
delete @target %ci* %n
expose @target
cd ..
bmuxmap
demuxmap
simplemap
opt_clean

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
