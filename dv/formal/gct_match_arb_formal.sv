`include "gct_formal.svh"

module gct_match_arb_formal
  import gct_pkg::*;
#(
    parameter  int unsigned NumRegions      = 1,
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
    input logic [MatchQuotaW-1:0] quota_i [NumRegions][NumTypes]
);

  seed_rd_t                    grant       [GrantsPerCycle];
  logic     [     EngineW-1:0] grant_engine[GrantsPerCycle];
  logic     [SeedsPerPass-1:0] grant_seeds [GrantsPerCycle];
  logic                        done;
  logic     [      SeedIdxW:0] trunc       [    NumRegions] [NumTypes];
  logic     [      GrantW-1:0] grants      [      NumTypes];

  gct_match_arb #(
      .NumRegions     (NumRegions),
      .NumTypes       (NumTypes),
      .NumMatchEngines(NumMatchEngines)
  ) u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .page_i        (page_i),
      .bank_i        (bank_i),
      .count_i       (count_i),
      .weight_i      (weight_i),
      .quota_i       (quota_i),
      .grant_o       (grant),
      .grant_engine_o(grant_engine),
      .grant_seeds_o (grant_seeds),
      .done_o        (done),
      .trunc_o       (trunc),
      .grants_o      (grants)
  );

  gct_match_arb_check #(
      .NumRegions     (NumRegions),
      .NumTypes       (NumTypes),
      .NumMatchEngines(NumMatchEngines)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .page_i        (page_i),
      .bank_i        (bank_i),
      .count_i       (count_i),
      .weight_i      (weight_i),
      .quota_i       (quota_i),
      .grant_o       (grant),
      .grant_engine_o(grant_engine),
      .grant_seeds_o (grant_seeds),
      .done_o        (done),
      .trunc_o       (trunc),
      .grants_o      (grants)
  );

  gct_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Induction needs the pass ranks and the counters that outlive a few cycles tied to the
  // checker, so these lemmas name internal signals. They are proved, never assumed, and hold for
  // builds that issue at least one grant per cycle and for the build with one match engine.
  localparam int unsigned NumReq = NumRegions * NumTypes;
  localparam int unsigned PassesPerReq = SeedsPerEngine / SeedsPerPass;
  localparam int unsigned GrantsPerStep =
      (NumMatchEngines >= PassCycles) ? NumMatchEngines / PassCycles : 1;
  localparam int unsigned StepCycles =
      (NumMatchEngines >= PassCycles) ? 1 : PassCycles / NumMatchEngines;
  localparam int unsigned MaxGrants = MatchPasses * NumMatchEngines / gct_pkg::NumMatchEngines;
  localparam int unsigned RegionGrants = MaxGrants / NumRegions;
  localparam int unsigned UsedGrants = RegionGrants * NumRegions;
  localparam bit Carries = NumTypes * PassesPerReq > RegionGrants;
  localparam int unsigned IssueCycles = MatchPasses / GrantsPerCycle;
  localparam int unsigned PhasePrefix = 2;
  localparam int unsigned PhaseRank = 3;
  localparam int unsigned PhaseIssue = 4;
  localparam int unsigned PhaseCommit = PhaseIssue + IssueCycles + 1;
  localparam int unsigned LastGrant = PhaseCommit - 1;
  localparam int unsigned PortLatency = 1;
  localparam int unsigned EngineAgeW = $clog2(PassCycles + 1);

  logic issuing;

  assign issuing = u_arb.busy_q && 32'(u_arb.phase_q) >= PhaseIssue;

  logic phase_holds;

  assign phase_holds = u_arb.busy_q == (32'(u_check.age_q) <= PhaseCommit)
                       && u_check.active_q == (32'(u_check.age_q) <= PhaseCommit + 1)
                       && (!u_arb.busy_q || 32'(u_arb.phase_q) == 32'(u_check.age_q));

  `GCT_FORMAL_ASSERT(lemma_phase, 1'b1, phase_holds)
  `GCT_FORMAL_ASSERT(lemma_page, u_arb.busy_q, u_arb.page_q == u_check.page_q)

  // carried credit of every region, and a last grant that keeps the pointer leaves a pass
  for (genvar r = 0; r < NumRegions; r++) begin : g_region_lemma
    `GCT_FORMAL_ASSERT(lemma_last_pending,
                       u_arb.busy_q && 32'(u_arb.phase_q) > PhasePrefix && u_arb.last_valid_q[r],
                       u_arb.last_advance_q[r] || u_arb.granted_q[r][u_arb.last_type_q[r]]
                                                  < u_arb.passes_q[r][u_arb.last_type_q[r]])

    if (Carries) begin : g_carry
      `GCT_FORMAL_ASSERT(lemma_credit, u_arb.busy_q, u_arb.credit_q[r] <= u_arb.ptr_weight[r])
      `GCT_FORMAL_ASSERT(lemma_pointer, 1'b1, 32'(u_arb.ptr_q[r]) < NumTypes)
      `GCT_FORMAL_COVER(credit_cut,
                        u_arb.clamp[r] && u_arb.credit_q[r] > u_arb.start_weight[r] + 1'b1)
    end else begin : g_no_carry
      `GCT_FORMAL_ASSERT(lemma_credit, 1'b1, u_arb.credit_q[r] == '0)
    end
  end

  logic round_holds;

  always_comb begin
    logic [31:0] round;

    round = 0;
    for (int s = 0; s < NumTypes; s++) begin
      round += 32'(u_arb.weight_q[s]);
    end
    round_holds = round == 32'(u_check.round_q);
    for (int s = 0; s < NumTypes; s++) begin
      if (u_arb.weight_q[s] == '0) begin
        round_holds = 1'b0;
      end
    end
  end

  `GCT_FORMAL_ASSERT(lemma_round, u_arb.busy_q, round_holds)

  // the checker's own event totals agree with each other
  logic needed_holds;

  always_comb begin
    needed_holds = 1'b1;
    for (int r = 0; r < NumRegions; r++) begin
      logic [31:0] needed;
      logic [31:0] granted;

      needed  = 0;
      granted = 0;
      for (int q = r * NumTypes; q < (r + 1) * NumTypes; q++) begin
        needed += 32'(u_check.passes_q[q]);
        granted += 32'(u_check.granted_q[q]);
        if (32'(u_check.eligible_q[q]) > SeedsPerEngine
            || u_check.eligible_q[q] > u_check.count_q[q]
            || 32'(u_check.passes_q[q])
            != (32'(u_check.eligible_q[q]) + SeedsPerPass - 1) / SeedsPerPass
            || u_check.granted_q[q] > u_check.passes_q[q]) begin
          needed_holds = 1'b0;
        end
      end
      if (granted != 32'(u_check.total_q[r])
          || 32'(u_check.needed_q[r]) != ((needed > RegionGrants) ? RegionGrants : needed)) begin
        needed_holds = 1'b0;
      end
    end
  end

  `GCT_FORMAL_ASSERT(lemma_needed, 1'b1, needed_holds)

  // nothing is counted before the first grant of an event reaches the ports
  logic fresh_holds;

  always_comb begin
    fresh_holds = 1'b1;
    for (int r = 0; r < NumRegions; r++) begin
      if (u_check.total_q[r] != '0) begin
        fresh_holds = 1'b0;
      end
    end
    for (int q = 0; q < NumReq; q++) begin
      if (u_check.granted_q[q] != '0 || u_check.wait_q[q] != '0) begin
        fresh_holds = 1'b0;
      end
    end
  end

  `GCT_FORMAL_ASSERT(
      lemma_fresh, u_check.active_q && 32'(u_check.age_q) <= PhaseIssue + PortLatency, fresh_holds)

  // every pipeline register of the rank build holds the value of its inputs once loaded
  logic built_holds;
  logic prefix_holds;
  logic rank_holds;

  assign built_holds = u_arb.eligible_q == u_arb.eligible_d && u_arb.passes_q == u_arb.passes_d
                       && u_arb.token_valid_q == u_arb.token_valid_d
                       && u_arb.token_round_q == u_arb.token_round_d
                       && u_arb.token_place_q == u_arb.token_place_d
                       && u_arb.visit_q == u_arb.visit_d
                       && u_arb.block_sum_q == u_arb.block_sum_d
                       && u_arb.block_low_q == u_arb.block_low_d && u_arb.upto_q == u_arb.upto_d;
  assign prefix_holds = u_arb.in_block_q == u_arb.in_block_d
                        && u_arb.block_ahead_q == u_arb.block_ahead_d
                        && u_arb.offset_high_q == u_arb.offset_high_d
                        && u_arb.offset_low_q == u_arb.offset_low_d;
  assign rank_holds = u_arb.slot_q == u_arb.slot_d;

  `GCT_FORMAL_ASSERT(lemma_built, u_arb.busy_q && 32'(u_arb.phase_q) >= PhasePrefix, built_holds)
  `GCT_FORMAL_ASSERT(lemma_prefix, u_arb.busy_q && 32'(u_arb.phase_q) > PhasePrefix, prefix_holds)
  `GCT_FORMAL_ASSERT(lemma_rank, u_arb.busy_q && 32'(u_arb.phase_q) > PhaseRank, rank_holds)

  // grant numbers passed, those of each region, and the passes each region granted in them
  logic [31:0] steps;
  logic [31:0] slots;
  logic [31:0] region_slots  [NumRegions];
  logic [31:0] region_passes [NumRegions];
  logic [31:0] region_issued [NumRegions];
  logic        issued_holds;
  logic        advance_holds;

  always_comb begin
    logic [31:0] phase;

    phase = 32'(u_arb.phase_q);
    if (phase > PhaseIssue + IssueCycles) begin
      phase = PhaseIssue + IssueCycles;
    end
    steps = (phase - PhaseIssue + StepCycles - 1) / StepCycles;
    slots = 32'(u_arb.step_num_q) * GrantsPerStep;
    issued_holds = 1'b1;
    advance_holds = 1'b1;
    for (int r = 0; r < NumRegions; r++) begin
      region_slots[r] = (slots > r) ? (slots - r + NumRegions - 1) / NumRegions : 0;
      if (region_slots[r] > RegionGrants) begin
        region_slots[r] = RegionGrants;
      end
      region_passes[r] = 0;
      for (int q = r * NumTypes; q < (r + 1) * NumTypes; q++) begin
        region_passes[r] += 32'(u_check.passes_q[q]);
      end
      region_issued[r] = (region_slots[r] < region_passes[r]) ? region_slots[r] : region_passes[r];
      if (region_issued[r] != 32'(u_check.total_d[r])) begin
        issued_holds = 1'b0;
      end
      if (region_issued[r] == region_passes[r] && u_arb.last_valid_q[r]
          && !u_arb.last_advance_q[r]) begin
        advance_holds = 1'b0;
      end
    end
  end

  `GCT_FORMAL_ASSERT(lemma_step, issuing && 32'(u_arb.phase_q) < PhaseIssue + IssueCycles,
                     32'(u_arb.step_cnt_q) == (32'(u_arb.phase_q) - PhaseIssue) % StepCycles)
  `GCT_FORMAL_ASSERT(lemma_steps, issuing, 32'(u_arb.step_num_q) == steps)
  `GCT_FORMAL_ASSERT(lemma_issued, issuing, issued_holds)
  `GCT_FORMAL_ASSERT(lemma_last_advance, issuing && u_arb.a_valid_q == '0, advance_holds)

  for (genvar e = 0; e < NumMatchEngines; e++) begin : g_engine_lemma
    `GCT_FORMAL_ASSERT(lemma_engine_age, 1'b1, 32'(u_check.engine_age_q[e]) <= PassCycles)
    `GCT_FORMAL_ASSERT(lemma_engine_rest, 32'(u_check.age_q) > LastGrant,
                       32'(u_check.engine_age_q[e]) == PassCycles
                       || 32'(u_check.engine_age_q[e]) + LastGrant + 1 >= 32'(u_check.age_q))

    if (StepCycles == 1) begin : g_every_cycle
      // engines are taken in the order of the grant numbers, used or not
      logic [EngineW-1:0] ahead;

      assign ahead = EngineW'(e) - EngineW'(issuing ? slots : 0);

      `GCT_FORMAL_ASSERT(lemma_engine, 1'b1,
                         32'(u_check.engine_age_d[e]) >= PassCycles
                         || 32'(u_check.engine_age_d[e]) + 1 + 32'(ahead) / GrantsPerStep
                            >= PassCycles)
    end else if (NumMatchEngines == 1) begin : g_one_engine
      // the port sees a grant only in the first cycle of a step, one step after the last one
      logic [31:0] since_first;
      logic [31:0] engine_age;
      logic        engine_holds;
      logic        port_holds;

      assign since_first = 32'(u_check.age_q) - (PhaseIssue + PortLatency);
      assign engine_age = 32'(u_check.engine_age_q[e]);
      assign engine_holds = 32'(u_check.age_q) > engine_age + PhaseIssue + PortLatency
                            && (since_first - engine_age - 1) % StepCycles == 0;
      assign port_holds = 32'(u_check.age_q) >= PhaseIssue + PortLatency
                          && since_first % StepCycles == 0;

      `GCT_FORMAL_ASSERT(lemma_engine, engine_age < PassCycles, engine_holds)
      `GCT_FORMAL_ASSERT(lemma_port_step, u_arb.grant_valid_q[0], port_holds)
    end
  end

  // Passes of a requester are granted in the order of their grant numbers. The grants of its
  // region still ahead of its next pass and those seen since its last grant stay below one round.
  for (genvar q = 0; q < NumReq; q++) begin : g_requester_lemma
    localparam int unsigned Region = q / NumTypes;
    localparam int unsigned SeedType = q % NumTypes;

    logic [31:0] passed;
    logic [31:0] next_rank;
    logic        wait_holds;

    always_comb begin
      logic [31:0] limit;

      limit = (slots < UsedGrants) ? slots : UsedGrants;
      passed = 0;
      next_rank = 0;
      for (int p = 0; p < PassesPerReq; p++) begin
        if (u_arb.token_valid_q[q*PassesPerReq+p]
            && 32'(u_arb.slot_q[q*PassesPerReq+p]) < limit) begin
          passed += 1;
        end
        if (p == 32'(u_check.granted_d[q])) begin
          next_rank = 32'(u_arb.slot_q[q*PassesPerReq+p]) / NumRegions;
        end
      end
    end

    assign wait_holds = next_rank >= region_issued[Region]
                        && 32'(u_check.wait_d[q]) + next_rank - region_issued[Region]
                           < 32'(u_check.round_q);

    `GCT_FORMAL_ASSERT(lemma_inputs, u_arb.busy_q,
                       u_arb.count_q[Region][SeedType] == u_check.count_q[q]
                       && (32'(u_arb.phase_q) < PhasePrefix
                       || (u_arb.eligible_q[Region][SeedType] == u_check.eligible_q[q]
                       && 32'(u_arb.passes_q[Region][SeedType]) == 32'(u_check.passes_q[q]))))
    `GCT_FORMAL_ASSERT(lemma_granted, u_arb.busy_q && 32'(u_arb.phase_q) > PhasePrefix,
                       32'(u_arb.granted_q[Region][SeedType]) == 32'(u_check.granted_q[q]))
    `GCT_FORMAL_ASSERT(lemma_slot, issuing && u_arb.token_valid_q[q*PassesPerReq],
                       32'(u_arb.slot_q[q*PassesPerReq]) % NumRegions == Region)
    `GCT_FORMAL_ASSERT(lemma_tokens, issuing, passed == 32'(u_check.granted_d[q]))
    `GCT_FORMAL_ASSERT(lemma_wait, issuing && u_check.granted_d[q] < u_check.passes_q[q],
                       wait_holds)
  end

endmodule
