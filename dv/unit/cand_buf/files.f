rtl/gct_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_cand_buf.sv
dv/unit/cand_buf/cand_buf_bench.sv
dv/unit/cand_buf/tb_cand_buf.sv
