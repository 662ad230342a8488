`include "gct_formal.svh"

module gct_match_arb_check
  import gct_pkg::*;
#(
    parameter  int unsigned NumRegions      = 8,
    parameter  int unsigned NumTypes        = 2,
    parameter  int unsigned NumMatchEngines = 16,
    localparam int unsigned EngineW         = (NumMatchEngines > 1) ? $clog2(NumMatchEngines) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   start_i,
    input logic                   page_i,
    input logic                   bank_i,
    input logic [     SeedIdxW:0] count_i [NumRegions][NumTypes],
    input logic [    WeightW-1:0] weight_i[  NumTypes],
    input logic [MatchQuotaW-1:0] quota_i [NumRegions][NumTypes],

    input seed_rd_t                    grant_o       [GrantsPerCycle],
    input logic     [     EngineW-1:0] grant_engine_o[GrantsPerCycle],
    input logic     [SeedsPerPass-1:0] grant_seeds_o [GrantsPerCycle],

    input logic              done_o,
    input logic [SeedIdxW:0] trunc_o [NumRegions][NumTypes],
    input logic [GrantW-1:0] grants_o[  NumTypes]
);

  localparam int unsigned NumReq = NumRegions * NumTypes;
  localparam int unsigned ReqW = (NumReq > 1) ? $clog2(NumReq) : 1;
  localparam int unsigned PassesPerReq = SeedsPerEngine / SeedsPerPass;
  localparam int unsigned PassCntW = $clog2(PassesPerReq + 1);
  localparam int unsigned MaxGrants = MatchPasses * NumMatchEngines / gct_pkg::NumMatchEngines;
  localparam int unsigned RegionGrants = MaxGrants / NumRegions;
  localparam int unsigned UsedGrants = RegionGrants * NumRegions;
  localparam int unsigned GrantCntW = $clog2(MatchPasses + 1);
  localparam int unsigned RoundW = $clog2(NumTypes * ((1 << WeightW) - 1) + 1);
  // cycles from the start to the first grant, and between the grants of one port
  localparam int unsigned GrantLead = 5;
  localparam int unsigned GrantsPerStep =
      (NumMatchEngines >= PassCycles) ? NumMatchEngines / PassCycles : 1;
  localparam int unsigned StepCycles =
      (NumMatchEngines >= PassCycles) ? 1 : PassCycles / NumMatchEngines;
  localparam int unsigned AgeW = 8;
  localparam int unsigned AgeMax = (1 << AgeW) - 1;
  localparam int unsigned EngineAgeW = $clog2(PassCycles + 1);

  // event window
  logic [AgeW-1:0] age_q;
  logic            active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q    <= AgeW'(AgeMax);
      active_q <= 1'b0;
    end else begin
      if (start_i) begin
        age_q <= AgeW'(1);
      end else if (age_q != AgeW'(AgeMax)) begin
        age_q <= age_q + AgeW'(1);
      end
      if (start_i) begin
        active_q <= 1'b1;
      end else if (done_o) begin
        active_q <= 1'b0;
      end
    end
  end

  // passes of every requester, from the seed counts, quotas and weights of the event, and the
  // passes that each region can grant
  logic                 page_q;
  logic [   SeedIdxW:0] count_q   [    NumReq];
  logic [   SeedIdxW:0] eligible_q[    NumReq];
  logic [ PassCntW-1:0] passes_q  [    NumReq];
  logic [   RoundW-1:0] round_q;
  logic [GrantCntW-1:0] needed_q  [NumRegions];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q  <= 1'b0;
      round_q <= '0;
      for (int q = 0; q < NumReq; q++) begin
        count_q[q]    <= '0;
        eligible_q[q] <= '0;
        passes_q[q]   <= '0;
      end
      for (int r = 0; r < NumRegions; r++) begin
        needed_q[r] <= '0;
      end
    end else if (start_i) begin
      logic [RoundW-1:0] round;

      round = '0;
      for (int s = 0; s < NumTypes; s++) begin
        round += RoundW'(weight_i[s]);
      end
      for (int r = 0; r < NumRegions; r++) begin
        int unsigned needed;

        needed = 0;
        for (int s = 0; s < NumTypes; s++) begin
          logic [SeedIdxW:0] eligible;

          eligible = count_i[r][s];
          if (32'(quota_i[r][s]) < 32'(eligible)) begin
            eligible = (SeedIdxW + 1)'(quota_i[r][s]);
          end
          if (32'(eligible) > SeedsPerEngine) begin
            eligible = (SeedIdxW + 1)'(SeedsPerEngine);
          end
          count_q[r*NumTypes+s] <= count_i[r][s];
          eligible_q[r*NumTypes+s] <= eligible;
          passes_q[r*NumTypes+s] <= PassCntW'((eligible + SeedsPerPass - 1) / SeedsPerPass);
          needed += (32'(eligible) + SeedsPerPass - 1) / SeedsPerPass;
        end
        needed_q[r] <= GrantCntW'((needed > RegionGrants) ? RegionGrants : needed);
      end
      page_q  <= page_i;
      round_q <= round;
    end
  end

  // Grants of this cycle, in grant order, against the passes still pending. Grant g comes
  // GrantLead cycles after the start plus g div 2 cycles, on port g mod 2, and belongs to region
  // g mod NumRegions as its grant g div NumRegions.
  logic [      PassCntW-1:0] granted_q          [         NumReq];
  logic [      PassCntW-1:0] granted_d          [         NumReq];
  logic [     GrantCntW-1:0] total_q            [     NumRegions];
  logic [     GrantCntW-1:0] total_d            [     NumRegions];
  logic [        RoundW-1:0] wait_q             [         NumReq];
  logic [        RoundW-1:0] wait_d             [         NumReq];
  logic [    EngineAgeW-1:0] engine_age_q       [NumMatchEngines];
  logic [    EngineAgeW-1:0] engine_age_d       [NumMatchEngines];

  logic [GrantsPerCycle-1:0] grant_valid;
  logic [GrantsPerCycle-1:0] grant_known;
  logic [GrantsPerCycle-1:0] grant_in_event;
  logic [GrantsPerCycle-1:0] grant_of_region;
  logic [GrantsPerCycle-1:0] grant_in_order;
  logic [GrantsPerCycle-1:0] grant_seeds_right;
  logic [GrantsPerCycle-1:0] grant_engine_right;
  logic [GrantsPerCycle-1:0] grant_engine_free;
  logic [GrantsPerCycle-1:0] grant_within_round;
  logic [GrantsPerCycle-1:0] grant_round_full;

  always_comb begin
    int unsigned since_lead;

    granted_d = granted_q;
    total_d   = total_q;
    wait_d    = wait_q;
    for (int e = 0; e < NumMatchEngines; e++) begin
      engine_age_d[e] = (32'(engine_age_q[e]) < PassCycles) ? engine_age_q[e] + 1'b1
                                                             : engine_age_q[e];
    end
    since_lead = 32'(age_q) - GrantLead;

    for (int p = 0; p < GrantsPerCycle; p++) begin
      seed_rd_t grant;
      int unsigned req;
      int unsigned region;
      int unsigned number;
      logic [PassCntW-1:0] pass;

      grant = grant_o[p];
      grant_valid[p] = grant.valid;
      grant_known[p] = 32'(grant.region) < NumRegions && 32'(grant.tidx) < NumTypes;
      region = 32'(grant.region);
      req = 32'(grant.region) * NumTypes + 32'(grant.tidx);
      if (!grant_known[p]) begin
        region = 0;
        req = 0;
      end
      pass = granted_d[req];
      number = since_lead / StepCycles * GrantsPerStep + ((GrantsPerStep > 1) ? p : 0);

      grant_in_event[p] = active_q && 32'(age_q) >= GrantLead && since_lead % StepCycles == 0
                          && number < UsedGrants;
      grant_of_region[p] = region == number % NumRegions
                           && 32'(total_d[region]) == number / NumRegions;
      grant_in_order[p] = pass < passes_q[req] && 32'(grant.index) == 32'(pass) * SeedsPerPass;
      grant_seeds_right[p] = 1'b1;
      for (int k = 0; k < SeedsPerPass; k++) begin
        if (grant_seeds_o[p][k] != (32'(pass) * SeedsPerPass + k < 32'(eligible_q[req]))) begin
          grant_seeds_right[p] = 1'b0;
        end
      end
      grant_engine_right[p] = 32'(grant_engine_o[p]) == number % NumMatchEngines
                              && (NumMatchEngines == 1 || 32'(grant_engine_o[p][0]) == p)
                              && grant.page == page_q;
      grant_engine_free[p] = 32'(engine_age_d[grant_engine_o[p]]) >= PassCycles;
      grant_within_round[p] = 1'b1;
      grant_round_full[p] = 1'b0;
      for (int q = 0; q < NumReq; q++) begin
        if (q / NumTypes == region && q != req && granted_d[q] < passes_q[q]) begin
          if (32'(wait_d[q]) + 1 >= 32'(round_q)) begin
            grant_within_round[p] = 1'b0;
          end
          if (32'(wait_d[q]) + 2 == 32'(round_q)) begin
            grant_round_full[p] = 1'b1;
          end
        end
      end

      if (grant.valid) begin
        granted_d[req]                  = pass + 1'b1;
        total_d[region]                 = total_d[region] + 1'b1;
        engine_age_d[grant_engine_o[p]] = '0;
        for (int q = 0; q < NumReq; q++) begin
          if (q / NumTypes == region) begin
            wait_d[q] = (q == req) ? '0 : wait_d[q] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumRegions; r++) begin
        total_q[r] <= '0;
      end
      for (int q = 0; q < NumReq; q++) begin
        granted_q[q] <= '0;
        wait_q[q]    <= '0;
      end
      for (int e = 0; e < NumMatchEngines; e++) begin
        engine_age_q[e] <= EngineAgeW'(PassCycles);
      end
    end else begin
      engine_age_q <= engine_age_d;
      for (int r = 0; r < NumRegions; r++) begin
        total_q[r] <= start_i ? '0 : total_d[r];
      end
      for (int q = 0; q < NumReq; q++) begin
        granted_q[q] <= start_i ? '0 : granted_d[q];
        wait_q[q]    <= start_i ? '0 : wait_d[q];
      end
    end
  end

  // report
  logic [    NumReq-1:0] trunc_right;
  logic [NumRegions-1:0] region_done;

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      region_done[r] = total_q[r] == needed_q[r];
    end
  end

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        int unsigned q;
        int unsigned seeds;

        q = r * NumTypes + s;
        seeds = 32'(granted_q[q]) * SeedsPerPass;
        if (seeds > 32'(eligible_q[q])) begin
          seeds = 32'(eligible_q[q]);
        end
        trunc_right[q] = 32'(trunc_o[r][s]) == 32'(count_q[q]) - seeds;
      end
    end
  end

  // passes granted per seed type
  logic [NumTypes-1:0] grants_right;

  always_comb begin
    for (int s = 0; s < NumTypes; s++) begin
      int unsigned passes;

      passes = 0;
      for (int r = 0; r < NumRegions; r++) begin
        passes += 32'(granted_q[r*NumTypes+s]);
      end
      grants_right[s] = 32'(grants_o[s]) == passes;
    end
  end

  // environment
  `GCT_FORMAL_ASSUME(start_once_per_slot, start_i, 32'(age_q) >= SlotCycles)
  for (genvar s = 0; s < NumTypes; s++) begin : g_weight
    `GCT_FORMAL_ASSUME(weight_nonzero, start_i, weight_i[s] != '0)
  end

  `GCT_FORMAL_COVER(start_back_to_back, start_i && 32'(age_q) == SlotCycles)
  `GCT_FORMAL_COVER(weight_one, start_i && weight_i[0] == WeightW'(1))

  // grants
  for (genvar p = 0; p < GrantsPerCycle; p++) begin : g_port
    `GCT_FORMAL_ASSERT(grant_during_event, grant_valid[p], grant_known[p] && grant_in_event[p])
    `GCT_FORMAL_ASSERT(grant_in_own_region, grant_valid[p], grant_of_region[p])
    `GCT_FORMAL_ASSERT(grant_next_pass, grant_valid[p], grant_in_order[p] && grant_seeds_right[p])
    `GCT_FORMAL_ASSERT(grant_engine_in_turn, grant_valid[p], grant_engine_right[p])
    `GCT_FORMAL_ASSERT(grant_engine_exclusive, grant_valid[p], grant_engine_free[p])
    `GCT_FORMAL_ASSERT(grant_round_bound, grant_valid[p], grant_within_round[p])

    // with one match engine every grant takes port 0
    if (NumMatchEngines > 1 || p == 0) begin : g_used
      `GCT_FORMAL_COVER(round_bound_reached, grant_valid[p] && grant_round_full[p])
    end
  end

  // report and progress
  `GCT_FORMAL_ASSERT(done_in_event, done_o, active_q)
  `GCT_FORMAL_ASSERT(done_in_slot, active_q, 32'(age_q) < SlotCycles)
  `GCT_FORMAL_ASSERT(every_pass_granted, done_o, &region_done)
  `GCT_FORMAL_ASSERT(truncation_counted, done_o, &trunc_right)
  `GCT_FORMAL_ASSERT(grants_counted, done_o, &grants_right)

endmodule
