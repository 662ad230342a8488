`include "gct_assert.svh"

module gct_match_arb
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the arbiter is built at reduced sizes from the same parameters
    parameter int unsigned NumRegions = 8,
    parameter int unsigned NumTypes = 2,
    parameter int unsigned NumMatchEngines = 16,
    // verilator lint_on VARHIDDEN
    localparam int unsigned EngineW = (NumMatchEngines > 1) ? $clog2(NumMatchEngines) : 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // event start, with the seed counts and constants of the event
    input logic                   start_i,
    input logic                   page_i,
    // verilator lint_off UNUSEDSIGNAL
    // unused, the carried credit is limited by weight whatever the bank
    input logic                   bank_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [     SeedIdxW:0] count_i [NumRegions][NumTypes],
    input logic [    WeightW-1:0] weight_i[  NumTypes],
    input logic [MatchQuotaW-1:0] quota_i [NumRegions][NumTypes],

    output seed_rd_t                    grant_o       [GrantsPerCycle],
    output logic     [     EngineW-1:0] grant_engine_o[GrantsPerCycle],
    output logic     [SeedsPerPass-1:0] grant_seeds_o [GrantsPerCycle],

    output logic              done_o,
    output logic [SeedIdxW:0] trunc_o[NumRegions][NumTypes]
);

  localparam int unsigned NumReq = NumRegions * NumTypes;
  localparam int unsigned ReqW = (NumReq > 1) ? $clog2(NumReq) : 1;
  localparam int unsigned TypeIdxW = (NumTypes > 1) ? $clog2(NumTypes) : 1;
  localparam int unsigned PassesPerReq = SeedsPerEngine / SeedsPerPass;
  localparam int unsigned PassW = $clog2(PassesPerReq);
  localparam int unsigned PassBitW = $clog2(SeedsPerPass);
  localparam int unsigned PassCntW = PassW + 1;
  localparam int unsigned Rounds = PassesPerReq;
  localparam int unsigned Halves = 2;
  localparam int unsigned VecW = Rounds * Halves * NumReq * PassesPerReq;
  localparam int unsigned Levels = $clog2(VecW);

  // grant rate and limit scale with the engine count
  localparam int unsigned GrantsPerStep =
      (NumMatchEngines >= PassCycles) ? NumMatchEngines / PassCycles : 1;
  localparam int unsigned StepCycles =
      (NumMatchEngines >= PassCycles) ? 1 : PassCycles / NumMatchEngines;
  localparam int unsigned StepW = (StepCycles > 1) ? $clog2(StepCycles) : 1;
  localparam int unsigned MaxGrants = MatchPasses * NumMatchEngines / gct_pkg::NumMatchEngines;
  localparam int unsigned GrantCntW = $clog2(MatchPasses + 1);
  localparam int unsigned IssueCycles = MatchPasses / GrantsPerCycle;

  // cycles after the start
  localparam int unsigned PhaseW = 7;
  localparam int unsigned PhasePasses = 1;
  localparam int unsigned PhaseBuild = 2;
  localparam int unsigned PhaseIssue = 3;
  localparam int unsigned PhaseCommit = PhaseIssue + IssueCycles + 2;

  function automatic logic [TypeIdxW-1:0] type_of(logic [ReqW-1:0] req);
    return TypeIdxW'(32'(req) % NumTypes);
  endfunction

  // Quotient and remainder of a pass number by a weight, weights of four and more never wrap.
  // The arms assign and the function returns once, because Verilator 5.052 loses the line
  // counts of case arms that return.
  function automatic logic [PassW-1:0] pass_div(logic [PassW-1:0] pass, logic [WeightW-1:0] weight);
    logic [PassW-1:0] quotient;
    case (weight)
      WeightW'(1): quotient = pass;
      WeightW'(2): quotient = pass >> 1;
      WeightW'(3): quotient = PassW'(pass == PassW'(3));
      default:     quotient = '0;
    endcase
    return quotient;
  endfunction

  function automatic logic [PassW-1:0] pass_mod(logic [PassW-1:0] pass, logic [WeightW-1:0] weight);
    logic [PassW-1:0] remainder;
    case (weight)
      WeightW'(1): remainder = '0;
      WeightW'(2): remainder = pass & PassW'(1);
      WeightW'(3): remainder = (pass == PassW'(3)) ? '0 : pass;
      default:     remainder = pass;
    endcase
    return remainder;
  endfunction

  // event state
  logic                                 busy_q;
  logic [     PhaseW-1:0]               phase_q;
  logic                                 page_q;
  logic [     NumReq-1:0][  SeedIdxW:0] count_q;
  logic [     NumReq-1:0][  SeedIdxW:0] eligible_q;
  logic [     NumReq-1:0][PassCntW-1:0] passes_q;
  logic [   NumTypes-1:0][ WeightW-1:0] weight_q;
  logic [MatchQuotaW-1:0]               quota_q    [NumReq];

  // carried between events
  logic [       ReqW-1:0]               ptr_q;
  logic [    WeightW-1:0]               credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      phase_q <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      phase_q <= PhaseW'(1);
    end else if (busy_q) begin
      busy_q  <= phase_q != PhaseW'(PhaseCommit);
      phase_q <= phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q <= 1'b0;
    end else if (start_i) begin
      page_q <= page_i;
    end
  end

  // a zero weight is refused by the constants check, and counts as one here
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int s = 0; s < NumTypes; s++) begin
        weight_q[s] <= (weight_i[s] == '0) ? WeightW'(1) : weight_i[s];
      end
      for (int r = 0; r < NumRegions; r++) begin
        for (int s = 0; s < NumTypes; s++) begin
          count_q[r*NumTypes+s] <= count_i[r][s];
          quota_q[r*NumTypes+s] <= quota_i[r][s];
        end
      end
    end
  end

  // eligible seeds and passes
  always_ff @(posedge clk_i) begin
    if (busy_q && phase_q == PhaseW'(PhasePasses)) begin
      for (int q = 0; q < NumReq; q++) begin
        logic [SeedIdxW:0] eligible;
        eligible = count_q[q];
        if (32'(quota_q[q]) < 32'(eligible)) begin
          eligible = (SeedIdxW + 1)'(quota_q[q]);
        end
        if (32'(eligible) > SeedsPerEngine) begin
          eligible = (SeedIdxW + 1)'(SeedsPerEngine);
        end
        eligible_q[q] <= eligible;
        passes_q[q]   <= PassCntW'((32'(eligible) + SeedsPerPass - 1) / SeedsPerPass);
      end
    end
  end

  // pass tokens in grant order: round, requesters from the pointer up, then those below it,
  // then pass number
  logic [VecW-1:0] tokens;

  always_comb begin
    for (int i = 0; i < VecW; i++) begin
      int unsigned pass;
      int unsigned req;
      int unsigned half;
      int unsigned round;
      logic carried;
      logic [WeightW-1:0] weight;
      logic [PassW-1:0] pass_round;

      pass = i % PassesPerReq;
      req = (i / PassesPerReq) % NumReq;
      half = (i / (PassesPerReq * NumReq)) % Halves;
      round = i / (PassesPerReq * NumReq * Halves);

      weight = weight_q[req%NumTypes];
      carried = ReqW'(req) == ptr_q && credit_q != '0;
      if (!carried) begin
        pass_round = pass_div(PassW'(pass), weight);
      end else if (32'(credit_q) > pass) begin
        pass_round = '0;
      end else begin
        pass_round = PassW'(1) + pass_div(PassW'(pass - 32'(credit_q)), weight);
      end

      tokens[i] = pass < 32'(passes_q[req]) && 32'(pass_round) == round
                  && (ReqW'(req) < ptr_q) == (half == 1);
    end
  end

  // issue, the first one or two remaining tokens per step
  logic [VecW-1:0] rem_q;
  logic [VecW-1:0] any_upto;
  logic [VecW-1:0] two_upto;
  logic [VecW-1:0] before_one;
  logic [VecW-1:0] before_two;
  logic [VecW-1:0] first_hot;
  logic [VecW-1:0] second_hot;

  // parallel prefix, at least one and at least two tokens up to each position
  always_comb begin
    any_upto = rem_q;
    two_upto = '0;
    for (int l = 0; l < Levels; l++) begin
      two_upto = two_upto | (two_upto << (2 ** l)) | (any_upto & (any_upto << (2 ** l)));
      any_upto = any_upto | (any_upto << (2 ** l));
    end
  end

  assign before_one = any_upto << 1;
  assign before_two = two_upto << 1;
  assign first_hot  = rem_q & ~before_one;
  assign second_hot = (GrantsPerStep > 1) ? (rem_q & before_one & ~before_two) : '0;

  logic [    StepW-1:0] step_cnt_q;
  logic                 issue_phase;
  logic                 step;
  logic [GrantCntW-1:0] issued_q;
  logic                 take_first;
  logic                 take_second;

  assign issue_phase = busy_q && phase_q >= PhaseW'(PhaseIssue)
                       && phase_q < PhaseW'(PhaseIssue + IssueCycles);
  assign step = issue_phase && step_cnt_q == '0;
  assign take_first = step && (|first_hot) && 32'(issued_q) < MaxGrants;
  assign take_second = step && (|second_hot) && 32'(issued_q) + 1 < MaxGrants;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q      <= '0;
      issued_q   <= '0;
      step_cnt_q <= '0;
    end else if (busy_q && phase_q == PhaseW'(PhaseBuild)) begin
      rem_q      <= tokens;
      issued_q   <= '0;
      step_cnt_q <= '0;
    end else if (issue_phase) begin
      if (step) begin
        rem_q <= (GrantsPerStep > 1) ? (rem_q & before_two) : (rem_q & before_one);
      end
      issued_q   <= issued_q + GrantCntW'(take_first) + GrantCntW'(take_second);
      step_cnt_q <= (StepCycles > 1) ? step_cnt_q + 1'b1 : '0;
    end
  end

  // token position to requester and pass
  logic [GrantsPerStep-1:0] a_valid_d;
  logic [         ReqW-1:0] a_req_d   [GrantsPerStep];
  logic [        PassW-1:0] a_pass_d  [GrantsPerStep];

  always_comb begin
    for (int g = 0; g < GrantsPerStep; g++) begin
      a_req_d[g]  = '0;
      a_pass_d[g] = '0;
      for (int i = 0; i < VecW; i++) begin
        if (g == 0 ? first_hot[i] : second_hot[i]) begin
          a_req_d[g]  = a_req_d[g] | ReqW'((i / PassesPerReq) % NumReq);
          a_pass_d[g] = a_pass_d[g] | PassW'(i % PassesPerReq);
        end
      end
    end
    a_valid_d[0] = take_first;
    if (GrantsPerStep > 1) begin
      a_valid_d[GrantsPerStep-1] = take_second;
    end
  end

  logic [GrantsPerStep-1:0] a_valid_q;
  logic [         ReqW-1:0] a_req_q   [GrantsPerStep];
  logic [        PassW-1:0] a_pass_q  [GrantsPerStep];
  logic [      EngineW-1:0] a_engine_q[GrantsPerStep];
  logic [GrantsPerStep-1:0] a_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= '0;
    end else begin
      a_valid_q <= a_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < GrantsPerStep; g++) begin
      a_req_q[g]    <= a_req_d[g];
      a_pass_q[g]   <= a_pass_d[g];
      a_engine_q[g] <= EngineW'((32'(issued_q) + g) % NumMatchEngines);
      a_port_q[g]   <= (NumMatchEngines > 1) && ((32'(issued_q) + g) % 2 == 1);
    end
  end

  // credit after each grant
  logic [WeightW-1:0] credit_left[GrantsPerStep];
  logic               advance    [GrantsPerStep];

  always_comb begin
    for (int g = 0; g < GrantsPerStep; g++) begin
      logic [WeightW-1:0] weight;
      logic carried;
      logic [PassW-1:0] pass_in_quantum;

      weight = weight_q[type_of(a_req_q[g])];
      carried = a_req_q[g] == ptr_q && credit_q != '0;
      pass_in_quantum = carried ? a_pass_q[g] - PassW'(credit_q) : a_pass_q[g];
      credit_left[g] = weight - WeightW'(pass_mod(pass_in_quantum, weight)) - 1'b1;
      if (carried && WeightW'(a_pass_q[g]) < credit_q) begin
        credit_left[g] = credit_q - WeightW'(a_pass_q[g]) - 1'b1;
      end
      advance[g] = credit_left[g] == '0 || PassCntW'(a_pass_q[g]) + 1'b1 == passes_q[a_req_q[g]];
    end
  end

  // grant ports, the port of a grant is the parity of its engine

  logic                        grant_valid_q [GrantsPerCycle];
  seed_rd_t                    grant_q       [GrantsPerCycle];
  logic     [     EngineW-1:0] grant_engine_q[GrantsPerCycle];
  logic     [SeedsPerPass-1:0] grant_seeds_q [GrantsPerCycle];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < GrantsPerCycle; p++) begin
        grant_valid_q[p] <= 1'b0;
      end
    end else begin
      for (int p = 0; p < GrantsPerCycle; p++) begin
        grant_valid_q[p] <= 1'b0;
        for (int g = 0; g < GrantsPerStep; g++) begin
          if (a_valid_q[g] && 32'(a_port_q[g]) == p) begin
            grant_valid_q[p] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < GrantsPerCycle; p++) begin
      for (int g = 0; g < GrantsPerStep; g++) begin
        if (a_valid_q[g] && 32'(a_port_q[g]) == p) begin
          grant_q[p].page   <= page_q;
          grant_q[p].region <= RegionW'(32'(a_req_q[g]) / NumTypes);
          grant_q[p].tidx   <= TypeW'(32'(a_req_q[g]) % NumTypes);
          grant_q[p].index  <= {a_pass_q[g], PassBitW'(0)};
          grant_engine_q[p] <= a_engine_q[g];
          for (int k = 0; k < SeedsPerPass; k++) begin
            grant_seeds_q[p][k] <= 32'(a_pass_q[g]) * SeedsPerPass + k
                                   < 32'(eligible_q[a_req_q[g]]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < GrantsPerCycle; p++) begin
      grant_o[p] = grant_q[p];
      grant_o[p].valid = grant_valid_q[p];
    end
  end

  assign grant_engine_o = grant_engine_q;
  assign grant_seeds_o  = grant_seeds_q;

  // passes granted per requester, and the state after the last grant
  logic [ NumReq-1:0][PassCntW-1:0] granted_q;
  logic                             last_valid_q;
  logic [   ReqW-1:0]               last_req_q;
  logic                             last_advance_q;
  logic [WeightW-1:0]               last_credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      for (int q = 0; q < NumReq; q++) begin
        granted_q[q] <= '0;
      end
    end else if (busy_q && phase_q == PhaseW'(PhaseBuild)) begin
      last_valid_q <= 1'b0;
      for (int q = 0; q < NumReq; q++) begin
        granted_q[q] <= '0;
      end
    end else begin
      for (int g = 0; g < GrantsPerStep; g++) begin
        if (a_valid_q[g]) begin
          granted_q[a_req_q[g]] <= PassCntW'(a_pass_q[g]) + 1'b1;
          last_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < GrantsPerStep; g++) begin
      if (a_valid_q[g]) begin
        last_req_q     <= a_req_q[g];
        last_advance_q <= advance[g];
        last_credit_q  <= credit_left[g];
      end
    end
  end

  // commit and report
  logic              commit;
  logic              done_q;
  logic [SeedIdxW:0] trunc_q[NumReq];

  assign commit = busy_q && phase_q == PhaseW'(PhaseCommit);

  // Cut the carried credit to the weight of the requester at the pointer before the token build.
  // A bank swap can lower that weight below the credit, which would break the round bound.
  logic [WeightW-1:0] ptr_weight;
  logic               clamp;

  assign ptr_weight = weight_q[type_of(ptr_q)];
  assign clamp = busy_q && phase_q == PhaseW'(PhasePasses) && credit_q > ptr_weight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q    <= '0;
      credit_q <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= commit;
      if (clamp) begin
        credit_q <= ptr_weight;
      end
      if (commit && last_valid_q) begin
        if (last_advance_q) begin
          ptr_q    <= (32'(last_req_q) == NumReq - 1) ? '0 : last_req_q + 1'b1;
          credit_q <= '0;
        end else begin
          ptr_q    <= last_req_q;
          credit_q <= last_credit_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit) begin
      for (int q = 0; q < NumReq; q++) begin
        logic [SeedIdxW+PassBitW:0] granted_seeds;
        granted_seeds = (SeedIdxW + PassBitW + 1)'(granted_q[q]) << PassBitW;
        if (granted_seeds > (SeedIdxW + PassBitW + 1)'(eligible_q[q])) begin
          granted_seeds = (SeedIdxW + PassBitW + 1)'(eligible_q[q]);
        end
        trunc_q[q] <= count_q[q] - (SeedIdxW + 1)'(granted_seeds);
      end
    end
  end

  assign done_o = done_q;

  for (genvar r = 0; r < NumRegions; r++) begin : g_trunc_region
    for (genvar s = 0; s < NumTypes; s++) begin : g_trunc_type
      assign trunc_o[r][s] = trunc_q[r*NumTypes+s];
    end
  end

  // checks
  localparam int unsigned NowW = $clog2(GrantsPerCycle + 1);

  logic [NowW-1:0] grants_now;

  always_comb begin
    grants_now = '0;
    for (int p = 0; p < GrantsPerCycle; p++) begin
      grants_now += NowW'(grant_valid_q[p]);
    end
  end

  `GCT_ASSERT(at_most_two_grants, 32'(grants_now) <= GrantsPerCycle)
  `GCT_ASSERT(start_when_idle, start_i |-> !busy_q)
  `GCT_ASSERT(grants_in_limit, 32'(issued_q) <= MaxGrants)
  `GCT_ASSERT(credit_within_weight,
              busy_q && phase_q == PhaseW'(PhaseBuild) |-> credit_q <= ptr_weight)
  `GCT_COVER(credit_clamped, clamp)

  for (genvar g = 0; g < GrantsPerStep; g++) begin : g_check_grant
    `GCT_ASSERT(granted_had_pending_pass,
                a_valid_q[g] |-> PassCntW'(a_pass_q[g]) < passes_q[a_req_q[g]]
                                 && PassCntW'(a_pass_q[g]) >= granted_q[a_req_q[g]])
    `GCT_ASSERT(credit_within_quantum,
                a_valid_q[g] |-> credit_left[g] < weight_q[type_of(
                    a_req_q[g]
                )] || (a_req_q[g] == ptr_q && credit_left[g] < credit_q))
  end

  for (genvar s = 0; s < NumTypes; s++) begin : g_check_type
    `GCT_ASSERT(weight_nonzero, start_i |-> weight_i[s] != '0)
  end

`ifndef SYNTHESIS
  // grants seen by each pending requester since its last grant, against one round of all
  localparam int unsigned WaitW = 8;

  logic [WaitW-1:0] round_grants;
  logic [WaitW-1:0] wait_q[NumReq];

  always_comb begin
    round_grants = '0;
    for (int s = 0; s < NumTypes; s++) begin
      round_grants += WaitW'(NumRegions) * WaitW'(weight_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumReq; q++) begin
        wait_q[q] <= '0;
      end
    end else if (busy_q && phase_q == PhaseW'(PhaseBuild)) begin
      for (int q = 0; q < NumReq; q++) begin
        wait_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NumReq; q++) begin
        logic [WaitW-1:0] count;
        count = wait_q[q];
        for (int g = 0; g < GrantsPerStep; g++) begin
          if (a_valid_q[g]) begin
            count = (32'(a_req_q[g]) == q) ? '0 : count + 1'b1;
          end
        end
        wait_q[q] <= count;
      end
    end
  end

  for (genvar q = 0; q < NumReq; q++) begin : g_bound
    logic pending;
    logic granted_now;
    logic [WaitW-1:0] waited;

    assign pending = granted_q[q] < passes_q[q];

    // grants to others ahead of this requester's grant in the current step
    always_comb begin
      granted_now = 1'b0;
      waited = wait_q[q];
      for (int g = 0; g < GrantsPerStep; g++) begin
        if (a_valid_q[g] && !granted_now) begin
          if (32'(a_req_q[g]) == q) begin
            granted_now = 1'b1;
          end else begin
            waited = waited + 1'b1;
          end
        end
      end
    end

    `GCT_ASSERT(granted_within_round,
                busy_q && phase_q > PhaseW'(PhaseBuild) && pending |-> waited < round_grants)
    `GCT_COVER(round_bound_reached, granted_now && waited == round_grants - 1'b1)
  end
`endif

endmodule
