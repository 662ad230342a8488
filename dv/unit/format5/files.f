rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_format_load.sv
rtl/gct_format_rank_row.sv
rtl/gct_format_rank.sv
rtl/gct_format_wr.sv
rtl/gct_format_emit.sv
rtl/gct_table_copy.sv
rtl/gct_format.sv
dv/tb/tb_const_bus.sv
dv/unit/format/tb_format.sv
dv/unit/format5/tb_format5.sv
