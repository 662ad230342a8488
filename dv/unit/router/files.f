rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_router_mem.sv
rtl/gct_router.sv
dv/unit/router/tb_router.sv
