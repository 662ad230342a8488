`include "gct_assert.svh"

module gct_dupr
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the unit size is a parameter named like the package constant it defaults to
    parameter int unsigned NumRegions = gct_pkg::NumRegions,
    // verilator lint_on VARHIDDEN
    parameter int unsigned NumTypes   = NumSeedTypes,
    // cand5_t, fit5_wr_t and fitted5_t in the displaced build, as structs or vectors
    parameter type cand_in_t = cand_t,
    parameter type fit_in_t = fit_wr_t,
    parameter type fit_out_t = fitted_t,
    parameter logic [gct_pkg::NumRegions-1:0][NumSeedTypesMax-1:0][FitQuotaW-1:0] DefaultFitQuota =
        gct_const_pkg::DefaultConsts.fit_quota
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  win_t                           win_admit_i,
    input  win_t                           win_dup_i,
    input  const_wr_t                      const_wr_i,
    output cand_rd_t                       cb_rd_o        [NumRegions],
    input  cand_in_t  [  SeedsPerPass-1:0] cb_rd_data_i   [NumRegions],
    output fit_in_t                        fit_wr_o       [NumRegions],
    output fit_rd_t                        ft_rd_o        [NumRegions],
    input  fit_out_t                       ft_rd_data_i   [NumRegions],
    output logic                           keep_valid_o,
    output logic      [          EvtW-1:0] keep_event_o,
    output logic      [ThreadsPerLane-1:0] keep_o         [NumRegions],
    output logic                           adm_rpt_valid_o,
    output logic      [          EvtW-1:0] adm_rpt_event_o,
    output logic      [   AdmitCountW-1:0] adm_guest_o    [NumRegions],
    output logic      [   AdmitCountW-1:0] adm_merge_o    [NumRegions],
    output logic      [        SeedIdxW:0] adm_fit_trunc_o[NumRegions][NumTypes],
    output logic                           dup_rpt_valid_o,
    output logic      [          EvtW-1:0] dup_rpt_event_o,
    output logic      [               6:0] dup_removed_o  [NumRegions]
);

  gct_admit #(
      .NumRegions     (NumRegions),
      .NumTypes       (NumTypes),
      .cand_in_t      (cand_in_t),
      .fit_in_t       (fit_in_t),
      .DefaultFitQuota(DefaultFitQuota)
  ) u_admit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .win_admit_i    (win_admit_i),
      .const_wr_i     (const_wr_i),
      .cb_rd_o        (cb_rd_o),
      .cb_rd_data_i   (cb_rd_data_i),
      .fit_wr_o       (fit_wr_o),
      .rpt_valid_o    (adm_rpt_valid_o),
      .rpt_event_o    (adm_rpt_event_o),
      .rpt_guest_o    (adm_guest_o),
      .rpt_merge_o    (adm_merge_o),
      .rpt_fit_trunc_o(adm_fit_trunc_o)
  );

  gct_dup #(
      .NumRegions(NumRegions),
      .fit_out_t (fit_out_t)
  ) u_dup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .win_dup_i    (win_dup_i),
      .ft_rd_o      (ft_rd_o),
      .ft_rd_data_i (ft_rd_data_i),
      .keep_valid_o (keep_valid_o),
      .keep_event_o (keep_event_o),
      .keep_o       (keep_o),
      .rpt_valid_o  (dup_rpt_valid_o),
      .rpt_event_o  (dup_rpt_event_o),
      .rpt_removed_o(dup_removed_o)
  );

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT_INIT(regions_in_range, NumRegions >= 1 && NumRegions <= gct_pkg::NumRegions)
  `GCT_ASSERT(one_keep_per_report, keep_valid_o == dup_rpt_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
