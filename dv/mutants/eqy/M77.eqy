# the mutant builds the read row register of gct_ram_1r1w also when the memory has one row
# of register files, as every stub memory bank has. the register resets to 0 and loads the
# row of a read address below the depth of one register file, which is 0 again. the proof
# reads one bank copy through gct_stubmem_bank, which starts in reset, with the register
# file models of the ASAP7 build as black boxes. Yosys takes a read past the last row as
# undefined, which a proof could match to anything, so the row multiplexers are mapped to
# gates and their undefined bits tied to 0 before the designs are compared.

[gold]
read_slang -D SYNTHESIS -D GCT_ASAP7_MACROS -I gold gold/gct_pkg.sv gold/gct_ram_1r1w.sv dv/gate/fakeregfile.v dv/mutants/eqy/gct_stubmem_bank.sv --top gct_stubmem_bank --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64

[gate]
read_slang -D SYNTHESIS -D GCT_ASAP7_MACROS -I rtl rtl/gct_pkg.sv rtl/gct_ram_1r1w.sv dv/gate/fakeregfile.v dv/mutants/eqy/gct_stubmem_bank.sv --top gct_stubmem_bank --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64

[script]
hierarchy -top gct_stubmem_bank
proc
flatten
techmap t:$shiftx
setundef -zero
opt_clean

[match gct_stubmem_bank]
gold-nomatch started_q,rst_n,*.read_row_q
gate-nomatch started_q,rst_n,*.read_row_q

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
