# the band tables and the setup registers that read them, the rest of the router cut away

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_router_mem.sv gold/gct_router.sv --top gct_router --blackboxed-module gct_router_mem

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_router_mem.sv rtl/gct_table_copy.sv rtl/gct_router.sv --top gct_router --blackboxed-module gct_router_mem
hierarchy -top gct_router
proc
flatten
cd gct_router
rename u_edge_band.table_q edge_band_q
rename u_z_band.table_q z_band_q
rename -hide w:u_edge_band.* w:u_z_band.*
cd ..

[script]
hierarchy -top gct_router
proc
flatten
cd gct_router
select -set target w:edge_band_q w:z_band_q w:setup_edge_q w:setup_band_q
delete @target %ci* %n
expose @target
cd ..
bmuxmap
simplemap
opt_clean

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
