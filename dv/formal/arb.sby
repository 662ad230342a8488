# one region with seed types 0 and 1, two requesters, sixteen match engines; the carry tasks
# build one match engine, whose grant limit of 7 passes leaves credit to the next event. The
# tasks ending in 2 build two regions, which own every other grant, 3 each with one match engine
# and grant 6 unused.
[tasks]
prove
cover
provecarry
covercarry
prove2
cover2
provecarry2
covercarry2

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 76
provecarry: mode prove
provecarry: depth 6
covercarry: mode cover
covercarry: depth 100
prove2: mode prove
prove2: depth 6
cover2: mode cover
cover2: depth 76
provecarry2: mode prove
provecarry2: depth 6
covercarry2: mode cover
covercarry2: depth 100
timeout 600
vcd off

[engines]
smtbmc yices

[script]
prove: read_slang -DFORMAL -I. gct_pkg.sv gct_match_arb.sv gct_formal_reset.sv gct_match_arb_check.sv gct_match_arb_formal.sv --top gct_match_arb_formal
cover: read_slang -DFORMAL -I. gct_pkg.sv gct_match_arb.sv gct_formal_reset.sv gct_match_arb_check.sv gct_match_arb_formal.sv --top gct_match_arb_formal
provecarry: read_slang -DFORMAL -I. -G NumMatchEngines=1 gct_pkg.sv gct_match_arb.sv gct_formal_reset.sv gct_match_arb_check.sv gct_match_arb_formal.sv --top gct_match_arb_formal
covercarry: read_slang -DFORMAL -I. -G NumMatchEngines=1 gct_pkg.sv gct_match_arb.sv gct_formal_reset.sv gct_match_arb_check.sv gct_match_arb_formal.sv --top gct_match_arb_formal
prove2: read_slang -DFORMAL -I. -G NumRegions=2 gct_pkg.sv gct_match_arb.sv gct_formal_reset.sv gct_match_arb_check.sv gct_match_arb_formal.sv --top gct_match_arb_formal
cover2: read_slang -DFORMAL -I. -G NumRegions=2 gct_pkg.sv gct_match_arb.sv gct_formal_reset.sv gct_match_arb_check.sv gct_match_arb_formal.sv --top gct_match_arb_formal
provecarry2: read_slang -DFORMAL -I. -G NumRegions=2 -G NumMatchEngines=1 gct_pkg.sv gct_match_arb.sv gct_formal_reset.sv gct_match_arb_check.sv gct_match_arb_formal.sv --top gct_match_arb_formal
covercarry2: read_slang -DFORMAL -I. -G NumRegions=2 -G NumMatchEngines=1 gct_pkg.sv gct_match_arb.sv gct_formal_reset.sv gct_match_arb_check.sv gct_match_arb_formal.sv --top gct_match_arb_formal
proc
flatten
opt -fast
prep -top gct_match_arb_formal

[files]
../../rtl/gct_assert.svh
../../rtl/gct_pkg.sv
../../rtl/gct_match_arb.sv
gct_formal.svh
gct_formal_reset.sv
gct_match_arb_check.sv
gct_match_arb_formal.sv
