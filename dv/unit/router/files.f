-Idv/formal
rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_router_mem.sv
rtl/gct_table_copy.sv
rtl/gct_router.sv
dv/formal/gct_router_check.sv
dv/formal/gct_router_bind.sv
dv/tb/tb_const_bus.sv
dv/unit/router/tb_router.sv
