# the default pick of a region is read only while the region has no queued row, and then
# the region drains no slot and its register file write enable is low. gct_ram_1r1w_ports
# stands in for the register files with the write port zeroed while the enable is low, so
# every register keeps its match point and one step of induction decides each partition.
# the regions are built alike by one loop, so two of them are taken, with the shared queue
# at its full 16 rows. the queued row data are cut to free inputs, because their write slot
# and enable are in the proof, and the read path, which the change does not reach, is
# deleted. the pick, drain and bank write nets stay out of the match points, so that each
# partition sees the queue state behind them. the row data partitions are left to
# bitwuzla, because yices at depth 2 had not finished them after eight minutes on a loaded
# machine, where bitwuzla at depth 1 took about three.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv dv/mutants/eqy/gct_ram_1r1w_ports.sv gold/gct_cand_buf.sv --top gct_cand_buf --no-implicit-memories -G NumRegions=2

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv dv/mutants/eqy/gct_ram_1r1w_ports.sv rtl/gct_cand_buf.sv --top gct_cand_buf --no-implicit-memories -G NumRegions=2

[script]
hierarchy -top gct_cand_buf
proc
flatten
cd gct_cand_buf
expose -input w:slot_row_q
select -set target w:used_q w:slot_region_q w:slot_page_q w:slot_addr_q w:*u_ram.*_q
delete @target %ci* %n
expose @target
cd ..
opt_clean

[match gct_cand_buf]
gold-nomatch region_slots,early_slots,pick_slots,queued,pick,pick_bank,drain,*.we,*.we_i,*.queued_page,*.queued_addr,*.queued_row,*.wpage,*.waddr,*.wdata,*.waddr_i,*.wdata_i
gate-nomatch region_slots,early_slots,pick_slots,queued,pick,pick_bank,drain,*.we,*.we_i,*.queued_page,*.queued_addr,*.queued_row,*.wpage,*.waddr,*.wdata,*.waddr_i,*.wdata_i

[collect *]
join *

[strategy induction]
use sby
depth 1
engine smtbmc bitwuzla
