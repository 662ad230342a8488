dv/model/gct_spy_model_pkg.sv
dv/tb/tb_pkg.sv
dv/tb/tb_rules_pkg.sv
dv/tb/tb_link_driver.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_stream_sink.sv
dv/tb/tb_track_log.sv
dv/tb/tb_scoreboard.sv
dv/tb/tb_top.sv
