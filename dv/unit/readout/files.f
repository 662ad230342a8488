rtl/gct_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_readout.sv
dv/unit/readout/tb_readout.sv
