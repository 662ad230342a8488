+define+GCT_ASAP7_MACROS
rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_stubmem_cell.sv
rtl/gct_stubmem.sv
dv/gate/fakeregfile.v
dv/unit/stubmem/tb_stubmem.sv
dv/unit/stubmem_macro/tb_stubmem_macro.sv
