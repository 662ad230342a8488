rtl/gct_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_readout.sv
rtl/gct_spy_capture.sv
rtl/gct_spy_send.sv
rtl/gct_spy.sv
dv/unit/spy/tb_spy.sv
