rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_kf_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_kf_delay.sv
rtl/gct_kf_predict.sv
rtl/gct_recip_table.sv
rtl/gct_kf_recip.sv
rtl/gct_kf_gain.sv
rtl/gct_kf_commit.sv
rtl/gct_kf_update.sv
rtl/gct_kf_slope.sv
rtl/gct_kf_asin.sv
rtl/gct_kf_residual5.sv
rtl/gct_kf_cols5.sv
rtl/gct_kf_update5.sv
rtl/gct_table_copy.sv
rtl/gct_kf_lane.sv
rtl/gct_kf.sv
dv/tb/tb_const_bus.sv
dv/unit/kf/tb_kf_model_pkg.sv
dv/unit/kf/tb_kf_stim_pkg.sv
dv/unit/kf5/tb_kf5_model_pkg.sv
dv/unit/kf5/tb_kf5_stim_pkg.sv
dv/unit/kf5/tb_kf5_pulse.sv
dv/unit/kf5_n1/tb_kf5_n1.sv
