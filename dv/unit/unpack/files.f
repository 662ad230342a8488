rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_crc_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_vote.sv
rtl/gct_link_lane.sv
rtl/gct_unpack.sv
dv/unit/unpack/tb_unpack.sv
