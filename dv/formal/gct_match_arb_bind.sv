bind gct_match_arb gct_match_arb_check #(
    .NumRegions     (NumRegions),
    .NumTypes       (NumTypes),
    .NumMatchEngines(NumMatchEngines)
) u_arb_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start_i),
    .page_i        (page_i),
    .bank_i        (bank_i),
    .count_i       (count_i),
    .weight_i      (weight_i),
    .quota_i       (quota_i),
    .grant_o       (grant_o),
    .grant_engine_o(grant_engine_o),
    .grant_seeds_o (grant_seeds_o),
    .done_o        (done_o),
    .trunc_o       (trunc_o),
    .grants_o      (grants_o)
);

bind gct_match_arb gct_formal_reset u_reset_check (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
