`verilator_config
// the default constant set fills every table field, including those of seed types not built
lint_off -rule UNUSEDPARAM -file "*/gct_const_pkg.sv"
// the shared package declares the sizes of every build
lint_off -rule UNUSEDPARAM -file "*/gct_pkg.sv"
// the assertion macros disable on the asynchronous reset, which verilator reports as a synchronous use
lint_off -rule SYNCASYNCNET
// unit size parameters take the names of the package sizes that they default to
lint_off -rule VARHIDDEN
// a table copy is read whole or by bank, and its other output is left open
lint_off -rule PINCONNECTEMPTY -file "*/gct_*.sv" -match "*banks_o*"
lint_off -rule PINCONNECTEMPTY -file "*/gct_*.sv" -match "*table_o*"
