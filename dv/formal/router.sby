# two links and the L1 minus and plus memories of one region
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 86
cover: skip 72
timeout 600
vcd off

[engines]
prove: smtbmc yices
# yices takes several times as long as bitwuzla to reach the covers of the band limits
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. gct_pkg.sv gct_const_pkg.sv gct_router_mem.sv gct_table_copy.sv gct_router.sv gct_formal_reset.sv gct_router_check.sv gct_router_formal.sv --top gct_router_formal
proc
flatten
opt -fast
prep -top gct_router_formal

[files]
../../rtl/gct_assert.svh
../../rtl/gct_pkg.sv
../../rtl/gct_const_pkg.sv
../../rtl/gct_router_mem.sv
../../rtl/gct_table_copy.sv
../../rtl/gct_router.sv
gct_formal.svh
gct_formal_reset.sv
gct_router_check.sv
gct_router_formal.sv
