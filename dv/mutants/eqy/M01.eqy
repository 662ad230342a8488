# the enable flag of crc stage 2 is read only while the valid flag of that stage is high,
# and both are reloaded from stage 1 in every cycle out of reset. the flag and the valid
# and last flags of stage 2 stay out of the match points, so that their reset values are
# seen in one partition, and the stage 1 registers are cut to free inputs. the stub buffer
# is a black box.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_crc_pkg.sv gold/gct_ram_1r1w.sv gold/gct_link_lane.sv --top gct_link_lane --blackboxed-module gct_ram_1r1w

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_crc_pkg.sv rtl/gct_ram_1r1w.sv rtl/gct_link_lane.sv --top gct_link_lane --blackboxed-module gct_ram_1r1w

[script]
hierarchy -top gct_link_lane
proc
cd gct_link_lane
expose -input w:crc1_*
select -set target o:err_o o:replay_valid_o
delete @target %ci* %n
cd ..
opt_clean

[match gct_link_lane]
gold-nomatch crc2_enabled_q,crc2_valid_q,crc2_last_q
gate-nomatch crc2_enabled_q,crc2_valid_q,crc2_last_q

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
