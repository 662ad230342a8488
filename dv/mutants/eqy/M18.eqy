# the mutant adds a load past the last seed type to the block that holds the event
# constants, so the proof covers the registers of that block. the arbiter is a black box,
# and the match array and candidate buffer, whose type parameters slang cannot black-box,
# are built with one region and one engine, because the loop of the mutant runs over the
# seed types alone. the read outputs of the table copies are cut to free inputs. the
# bank multiplexers are mapped to single bits, because at full width they fill the
# partitions with constant bits that are never read.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_ram_1r1w.sv gold/gct_ram_1rw.sv gold/gct_cand_buf.sv gold/gct_match_arb.sv gold/gct_match_array.sv gold/gct_match_engine.sv gold/gct_match_lane.sv gold/gct_match_proj.sv gold/gct_table_copy.sv gold/gct_match.sv --top gct_match -G NumRegions=1 -G NumMatchEngines=1 --blackboxed-module gct_match_arb

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_ram_1rw.sv rtl/gct_cand_buf.sv rtl/gct_match_arb.sv rtl/gct_match_array.sv rtl/gct_match_engine.sv rtl/gct_match_lane.sv rtl/gct_match_proj.sv rtl/gct_table_copy.sv rtl/gct_match.sv --top gct_match -G NumRegions=1 -G NumMatchEngines=1 --blackboxed-module gct_match_arb

[script]
hierarchy -top gct_match
proc
cd gct_match
expose -input w:radius_table w:min_layers w:win_phi_table w:win_z_table
select -set target w:radius_q w:min_layers_q w:win_phi_q w:win_z_q
delete @target %ci* %n
expose @target
cd ..
bmuxmap
simplemap
opt_clean

[collect *]
join *

[strategy induction]
use sby
depth 3
