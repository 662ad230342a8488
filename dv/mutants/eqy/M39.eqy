# the reset value of the read register lasts until the first clock edge after reset,
# and admission takes a read word only two cycles after its own read, with its requests
# reset low. gct_cand_buf_taken masks each region's read word the same way and asserts
# reset in the first cycle, and gct_ram_1r1w_ports stands in for the register files. the
# read registers stay out of the match points, so the proof follows them from reset, and
# the valid bits, row numbers and register file data that enter them are cut to free
# inputs. abc pdr did not finish the read words within the time limit while they formed
# one partition, so they are proved by induction, which needs no invariant here because
# reset forces the mask low. x-propagation is off, because no index in the partition can
# fall outside its array.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv dv/mutants/eqy/gct_ram_1r1w_ports.sv gold/gct_cand_buf.sv dv/mutants/eqy/gct_cand_buf_taken.sv --top gct_cand_buf_taken

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv dv/mutants/eqy/gct_ram_1r1w_ports.sv rtl/gct_cand_buf.sv dv/mutants/eqy/gct_cand_buf_taken.sv --top gct_cand_buf_taken

[script]
hierarchy -top gct_cand_buf_taken
proc
flatten
cd gct_cand_buf_taken
expose -input w:u_buf.g_region[*].rd_seeds_q w:u_buf.g_region[*].rd_row_q w:u_buf.g_region[*].rd_row
select -set target o:rd_data*_o
delete @target %ci* %n
cd ..
opt_clean

[match gct_cand_buf_taken]
gold-nomatch started_q,rst_n,u_buf.rst_ni,u_buf.g_region*.u_ram.rst_ni,rd_data,taken,u_buf.rd_data_o,u_buf.g_region*.rd_data_q,g_region*.taken_q
gate-nomatch started_q,rst_n,u_buf.rst_ni,u_buf.g_region*.u_ram.rst_ni,rd_data,taken,u_buf.rd_data_o,u_buf.g_region*.rd_data_q,g_region*.taken_q

[collect *]
join *

[strategy induction]
use sby
depth 2
xprop off
