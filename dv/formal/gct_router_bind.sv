bind gct_router gct_router_check #(
    .NumLinks     (NumLinks),
    .NumRegions   (NumRegions),
    .MemsPerRegion(MemsPerRegion)
) u_router_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .win_route_i       (win_route_i),
    .edge_band_i       (u_edge_band.banks_o),
    .z_band_i          (u_z_band.banks_o),
    .replay_valid_i    (replay_valid_i),
    .replay_stub_i     (replay_stub_i),
    .replay_cycle_i    (replay_cycle_i),
    .mem_wr_o          (mem_wr_o),
    .mem_wr_page_o     (mem_wr_page_o),
    .mem_cnt_valid_o   (mem_cnt_valid_o),
    .mem_cnt_o         (mem_cnt_o),
    .rpt_valid_o       (rpt_valid_o),
    .rpt_event_o       (rpt_event_o),
    .rpt_port_trunc_o  (rpt_port_trunc_o),
    .rpt_budget_trunc_o(rpt_budget_trunc_o),
    .rpt_unrouted_o    (rpt_unrouted_o),
    .pick_i            ('0)
);

bind gct_router gct_formal_reset u_reset_check (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
