# one region with seed types 0 and 1, two requesters, sixteen match engines
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 76
timeout 600
vcd off

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. gct_pkg.sv gct_match_arb.sv gct_formal_reset.sv gct_match_arb_check.sv gct_match_arb_formal.sv --top gct_match_arb_formal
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
