rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_crc_pkg.sv
rtl/gct_kf_pkg.sv
rtl/gct_admit.sv
rtl/gct_admit_lane.sv
rtl/gct_cand_buf.sv
rtl/gct_const_regs.sv
rtl/gct_ctrl.sv
rtl/gct_dup.sv
rtl/gct_dup_row.sv
rtl/gct_dupr.sv
rtl/gct_format.sv
rtl/gct_format_emit.sv
rtl/gct_format_load.sv
rtl/gct_format_rank.sv
rtl/gct_format_rank_row.sv
rtl/gct_format_wr.sv
rtl/gct_kf.sv
rtl/gct_kf_commit.sv
rtl/gct_kf_delay.sv
rtl/gct_kf_gain.sv
rtl/gct_kf_lane.sv
rtl/gct_kf_predict.sv
rtl/gct_recip_table.sv
rtl/gct_kf_recip.sv
rtl/gct_kf_update.sv
rtl/gct_kf_slope.sv
rtl/gct_kf_asin.sv
rtl/gct_kf_residual5.sv
rtl/gct_kf_cols5.sv
rtl/gct_kf_update5.sv
rtl/gct_link_lane.sv
rtl/gct_match.sv
rtl/gct_match_arb.sv
rtl/gct_match_array.sv
rtl/gct_match_engine.sv
rtl/gct_match_lane.sv
rtl/gct_match_proj.sv
rtl/gct_monitor.sv
rtl/gct_monitor_counters.sv
rtl/gct_monitor_sum.sv
rtl/gct_monitor_totals.sv
rtl/gct_ram_1r1w.sv
rtl/gct_ram_1rw.sv
rtl/gct_readout.sv
rtl/gct_spy_capture.sv
rtl/gct_spy_send.sv
rtl/gct_spy.sv
rtl/gct_router.sv
rtl/gct_router_mem.sv
rtl/gct_rst_sync.sv
rtl/gct_seed.sv
rtl/gct_seed_calc.sv
rtl/gct_seed_engine.sv
rtl/gct_seed_triplet.sv
rtl/gct_seed_triplet_calc.sv
rtl/gct_seq.sv
rtl/gct_stubmem.sv
rtl/gct_stubmem_cell.sv
rtl/gct_table_copy.sv
rtl/gct_unpack.sv
rtl/gct_vote.sv
rtl/gct_top.sv
