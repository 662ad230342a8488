`include "gct_assert.svh"

module gct_match_arb
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the arbiter is built at reduced sizes from the same parameters
    parameter int unsigned NumRegions = 8,
    parameter int unsigned NumTypes = NumSeedTypes,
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
    output logic [SeedIdxW:0] trunc_o [NumRegions][NumTypes],
    output logic [GrantW-1:0] grants_o[  NumTypes]
);

  localparam int unsigned NumReq = NumRegions * NumTypes;
  localparam int unsigned RegIdxW = (NumRegions > 1) ? $clog2(NumRegions) : 1;
  localparam int unsigned TypeIdxW = (NumTypes > 1) ? $clog2(NumTypes) : 1;
  localparam int unsigned PassesPerReq = SeedsPerEngine / SeedsPerPass;
  localparam int unsigned PassW = $clog2(PassesPerReq);
  localparam int unsigned PassBitW = $clog2(SeedsPerPass);
  localparam int unsigned PassCntW = PassW + 1;
  localparam int unsigned Rounds = PassesPerReq;

  // grant rate and limit scale with the engine count
  localparam int unsigned GrantsPerStep =
      (NumMatchEngines >= PassCycles) ? NumMatchEngines / PassCycles : 1;
  localparam int unsigned StepCycles =
      (NumMatchEngines >= PassCycles) ? 1 : PassCycles / NumMatchEngines;
  localparam int unsigned StepW = (StepCycles > 1) ? $clog2(StepCycles) : 1;
  localparam int unsigned MaxGrants = MatchPasses * NumMatchEngines / gct_pkg::NumMatchEngines;
  localparam int unsigned IssueCycles = MatchPasses / GrantsPerCycle;

  // Tokens, one per pass. A token is ranked within its region, and rank j of region r takes
  // grant j * NumRegions + r of the event. Every region owns the same number of grants, so a
  // grant limit that the regions do not divide leaves its last grants unused.
  localparam int unsigned RegionGrants = MaxGrants / NumRegions;
  localparam int unsigned UsedGrants = RegionGrants * NumRegions;
  localparam int unsigned RegionTokens = NumTypes * PassesPerReq;
  localparam int unsigned NumTokens = NumReq * PassesPerReq;
  localparam int unsigned RankW = $clog2(RegionTokens + 1);
  localparam int unsigned SlotW = $clog2(NumTokens + 1);
  localparam int unsigned BlockReq = (NumTypes < 8) ? NumTypes : 8;
  localparam int unsigned NumBlocks = (NumTypes + BlockReq - 1) / BlockReq;
  localparam int unsigned BlockSeq = Rounds * NumBlocks;
  localparam int unsigned BlockSumW = $clog2(BlockReq * PassesPerReq + 1);
  localparam int unsigned EarlyLevels = 2;
  localparam int unsigned GrantShift = $clog2(GrantsPerStep);
  localparam int unsigned StepNumW = $clog2(IssueCycles + 1);

  // cycles after the start
  localparam int unsigned PhaseW = 7;
  localparam int unsigned PhasePasses = 1;
  localparam int unsigned PhasePrefix = 2;
  localparam int unsigned PhaseRank = 3;
  localparam int unsigned PhaseIssue = 4;
  localparam int unsigned PhaseCommit = PhaseIssue + IssueCycles + 1;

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
  logic                                             busy_q;
  logic [     PhaseW-1:0]                           phase_q;
  logic                                             page_q;
  logic [ NumRegions-1:0][NumTypes-1:0][SeedIdxW:0] count_q;
  logic [   NumTypes-1:0][ WeightW-1:0]             weight_q;
  logic [MatchQuotaW-1:0]                           quota_q  [NumRegions][NumTypes];

  // carried between events, one pointer and credit per region
  logic [ NumRegions-1:0][TypeIdxW-1:0]             ptr_q;
  logic [ NumRegions-1:0][ WeightW-1:0]             credit_q;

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
          count_q[r][s] <= count_i[r][s];
          quota_q[r][s] <= quota_i[r][s];
        end
      end
    end
  end

  // eligible seeds and passes
  logic [NumRegions-1:0][NumTypes-1:0][  SeedIdxW:0] eligible_d;
  logic [NumRegions-1:0][NumTypes-1:0][PassCntW-1:0] passes_d;

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        logic [SeedIdxW:0] eligible;
        eligible = count_q[r][s];
        if (32'(quota_q[r][s]) < 32'(eligible)) begin
          eligible = (SeedIdxW + 1)'(quota_q[r][s]);
        end
        if (32'(eligible) > SeedsPerEngine) begin
          eligible = (SeedIdxW + 1)'(SeedsPerEngine);
        end
        eligible_d[r][s] = eligible;
        passes_d[r][s]   = PassCntW'((32'(eligible) + SeedsPerPass - 1) >> PassBitW);
      end
    end
  end

  // round and place of every pass, visit sizes and block sums, per region
  logic [ NumTokens-1:0]                                             token_valid_d;
  logic [ NumTokens-1:0][   PassW-1:0]                               token_round_d;
  logic [ NumTokens-1:0][   PassW-1:0]                               token_place_d;
  logic [NumRegions-1:0][  Rounds-1:0][ NumTypes-1:0][ PassCntW-1:0] visit_d;
  logic [NumRegions-1:0][  Rounds-1:0][NumBlocks-1:0][BlockSumW-1:0] block_sum_d;
  logic [NumRegions-1:0][  Rounds-1:0][NumBlocks-1:0][BlockSumW-1:0] block_low_d;
  logic [NumRegions-1:0][BlockSeq-1:0][    RankW-1:0]                upto_d;

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        int unsigned q;
        logic carried;
        logic [WeightW-1:0] weight;

        q = r * NumTypes + s;
        weight = weight_q[s];
        carried = TypeIdxW'(s) == ptr_q[r] && credit_q[r] != '0;
        for (int p = 0; p < PassesPerReq; p++) begin
          logic [PassW-1:0] pass_round;
          if (!carried) begin
            pass_round = pass_div(PassW'(p), weight);
          end else if (32'(credit_q[r]) > p) begin
            pass_round = '0;
          end else begin
            pass_round = PassW'(1) + pass_div(PassW'(p - 32'(credit_q[r])), weight);
          end
          token_valid_d[q*PassesPerReq+p] = p < 32'(passes_d[r][s]);
          token_round_d[q*PassesPerReq+p] = pass_round;
        end
      end
    end

    // place of a pass among the passes of its visit
    for (int q = 0; q < NumReq; q++) begin
      for (int p = 0; p < PassesPerReq; p++) begin
        token_place_d[q*PassesPerReq+p] = '0;
        for (int o = 0; o < p; o++) begin
          if (token_round_d[q*PassesPerReq+o] == token_round_d[q*PassesPerReq+p]) begin
            token_place_d[q*PassesPerReq+p] += 1'b1;
          end
        end
      end
    end

    for (int r = 0; r < NumRegions; r++) begin
      for (int v = 0; v < Rounds; v++) begin
        for (int s = 0; s < NumTypes; s++) begin
          int unsigned q;
          q = r * NumTypes + s;
          visit_d[r][v][s] = '0;
          for (int p = 0; p < PassesPerReq; p++) begin
            if (token_valid_d[q*PassesPerReq+p] && 32'(token_round_d[q*PassesPerReq+p]) == v) begin
              visit_d[r][v][s] += 1'b1;
            end
          end
        end
      end
    end

    // block sums as adder trees
    for (int r = 0; r < NumRegions; r++) begin
      for (int v = 0; v < Rounds; v++) begin
        for (int b = 0; b < NumBlocks; b++) begin
          logic [BlockReq-1:0][BlockSumW-1:0] sum;
          logic [BlockReq-1:0][BlockSumW-1:0] low;

          for (int i = 0; i < BlockReq; i++) begin
            sum[i] = '0;
            low[i] = '0;
            if (b * BlockReq + i < NumTypes) begin
              sum[i] = BlockSumW'(visit_d[r][v][b*BlockReq+i]);
              low[i] = (TypeIdxW'(b * BlockReq + i) < ptr_q[r]) ? sum[i] : '0;
            end
          end
          for (int l = 0; (1 << l) < BlockReq; l++) begin
            for (int i = 0; i + (1 << l) < BlockReq; i += 2 << l) begin
              sum[i] += sum[i+(1<<l)];
              low[i] += low[i+(1<<l)];
            end
          end
          block_sum_d[r][v][b] = sum[0];
          block_low_d[r][v][b] = low[0];
        end
      end
    end

    // Sklansky prefix over the blocks of a region, rounds first, whose first levels are taken
    // here to balance the two cycles
    for (int r = 0; r < NumRegions; r++) begin
      for (int i = 0; i < BlockSeq; i++) begin
        upto_d[r][i] = RankW'(block_sum_d[r][i/NumBlocks][i%NumBlocks]);
      end
      for (int l = 0; l < EarlyLevels && (1 << l) < BlockSeq; l++) begin
        for (int i = 0; i < BlockSeq; i++) begin
          if ((i >> l) % 2 == 1) begin
            upto_d[r][i] += upto_d[r][((i>>(l+1))<<(l+1))+(1<<l)-1];
          end
        end
      end
    end
  end

  logic [NumRegions-1:0][NumTypes-1:0][SeedIdxW:0] eligible_q;
  logic [NumRegions-1:0][NumTypes-1:0][PassCntW-1:0] passes_q;
  logic [NumTokens-1:0] token_valid_q;
  logic [NumTokens-1:0][PassW-1:0] token_round_q;
  logic [NumTokens-1:0][PassW-1:0] token_place_q;
  logic [NumRegions-1:0][Rounds-1:0][NumTypes-1:0][PassCntW-1:0] visit_q;
  logic [NumRegions-1:0][Rounds-1:0][NumBlocks-1:0][BlockSumW-1:0] block_sum_q;
  logic [NumRegions-1:0][Rounds-1:0][NumBlocks-1:0][BlockSumW-1:0] block_low_q;
  logic [NumRegions-1:0][BlockSeq-1:0][RankW-1:0] upto_q;

  always_ff @(posedge clk_i) begin
    if (busy_q && phase_q == PhaseW'(PhasePasses)) begin
      eligible_q    <= eligible_d;
      passes_q      <= passes_d;
      token_valid_q <= token_valid_d;
      token_round_q <= token_round_d;
      token_place_q <= token_place_d;
      visit_q       <= visit_d;
      block_sum_q   <= block_sum_d;
      block_low_q   <= block_low_d;
      upto_q        <= upto_d;
    end
  end

  // passes ahead of each visit, split into the sum inside its block and the sum of the blocks
  // before it, rounds first
  logic [NumRegions-1:0][Rounds-1:0][ NumTypes-1:0][BlockSumW-1:0] in_block_d;
  logic [NumRegions-1:0][Rounds-1:0][NumBlocks-1:0][    RankW-1:0] block_ahead_d;
  logic [NumRegions-1:0][Rounds-1:0][    RankW-1:0]                offset_high_d;
  logic [NumRegions-1:0][Rounds-1:0][    RankW-1:0]                offset_low_d;

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      logic [ BlockSeq-1:0][RankW-1:0] upto;
      logic [NumBlocks-1:0][RankW-1:0] total;
      logic [NumBlocks-1:0][RankW-1:0] low;

      for (int v = 0; v < Rounds; v++) begin
        for (int b = 0; b < NumBlocks; b++) begin
          logic [BlockSumW-1:0] sum;
          sum = '0;
          for (int s = b * BlockReq; s < (b + 1) * BlockReq && s < NumTypes; s++) begin
            in_block_d[r][v][s] = sum;
            sum += BlockSumW'(visit_q[r][v][s]);
          end
        end
      end

      // rest of the prefix
      upto = upto_q[r];
      for (int l = EarlyLevels; (1 << l) < BlockSeq; l++) begin
        for (int i = 0; i < BlockSeq; i++) begin
          if ((i >> l) % 2 == 1) begin
            upto[i] += upto[((i>>(l+1))<<(l+1))+(1<<l)-1];
          end
        end
      end
      for (int i = 0; i < BlockSeq; i++) begin
        block_ahead_d[r][i/NumBlocks][i%NumBlocks] = (i == 0) ? '0 : upto[i-1];
      end

      // passes of each round below and from the pointer, summed as a tree
      for (int v = 0; v < Rounds; v++) begin
        for (int b = 0; b < NumBlocks; b++) begin
          total[b] = RankW'(block_sum_q[r][v][b]);
          low[b]   = RankW'(block_low_q[r][v][b]);
        end
        for (int l = 0; (1 << l) < NumBlocks; l++) begin
          for (int b = 0; b + (1 << l) < NumBlocks; b += 2 << l) begin
            total[b] += total[b+(1<<l)];
            low[b] += low[b+(1<<l)];
          end
        end
        offset_high_d[r][v] = total[0] - low[0];
        offset_low_d[r][v]  = '0 - low[0];
      end
    end
  end

  logic [NumRegions-1:0][Rounds-1:0][NumTypes-1:0][BlockSumW-1:0] in_block_q;
  logic [NumRegions-1:0][Rounds-1:0][NumBlocks-1:0][RankW-1:0] block_ahead_q;
  logic [NumRegions-1:0][Rounds-1:0][RankW-1:0] offset_high_q;
  logic [NumRegions-1:0][Rounds-1:0][RankW-1:0] offset_low_q;

  always_ff @(posedge clk_i) begin
    if (busy_q && phase_q == PhaseW'(PhasePrefix)) begin
      in_block_q    <= in_block_d;
      block_ahead_q <= block_ahead_d;
      offset_high_q <= offset_high_d;
      offset_low_q  <= offset_low_d;
    end
  end

  // Ranks count from the pointer of the region. A visit below the pointer comes after the rest
  // of its round, and one from the pointer up skips the passes below it.
  logic [NumTokens-1:0][RankW-1:0] rank_d;
  logic [NumTokens-1:0][SlotW-1:0] slot_d;
  logic [NumTokens-1:0][SlotW-1:0] slot_q;

  always_comb begin
    for (int t = 0; t < NumTokens; t++) begin
      int unsigned r;
      int unsigned s;
      logic [RankW-1:0] ahead;
      logic [BlockSumW-1:0] in_block;
      logic [RankW-1:0] offset;

      r = t / RegionTokens;
      s = t / PassesPerReq % NumTypes;
      ahead = '0;
      in_block = '0;
      offset = '0;
      for (int v = 0; v < Rounds; v++) begin
        if (32'(token_round_q[t]) == v) begin
          ahead = block_ahead_q[r][v][s/BlockReq];
          in_block = in_block_q[r][v][s];
          offset = (TypeIdxW'(s) < ptr_q[r]) ? offset_high_q[r][v] : offset_low_q[r][v];
        end
      end
      rank_d[t] = ahead + RankW'(in_block) + RankW'(token_place_q[t]) + offset;
      slot_d[t] = SlotW'(rank_d[t]) * SlotW'(NumRegions) + SlotW'(r);
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_q && phase_q == PhaseW'(PhaseRank)) begin
      slot_q <= slot_d;
    end
  end

  // issue, the passes whose grant number matches the step count
  logic [   StepW-1:0] step_cnt_q;
  logic [StepNumW-1:0] step_num_q;
  logic                issue_phase;
  logic                step;

  assign issue_phase = busy_q && phase_q >= PhaseW'(PhaseIssue)
                       && phase_q < PhaseW'(PhaseIssue + IssueCycles);
  assign step = issue_phase && step_cnt_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_cnt_q <= '0;
      step_num_q <= '0;
    end else if (busy_q && phase_q == PhaseW'(PhaseRank)) begin
      step_cnt_q <= '0;
      step_num_q <= '0;
    end else if (issue_phase) begin
      step_cnt_q <= (StepCycles > 1) ? step_cnt_q + 1'b1 : '0;
      if (step) begin
        step_num_q <= step_num_q + 1'b1;
      end
    end
  end

  logic [    NumTokens-1:0] hit       [GrantsPerStep];
  logic [GrantsPerStep-1:0] a_valid_d;
  logic [        PassW-1:0] a_pass_d  [GrantsPerStep];
  logic [      EngineW-1:0] a_engine_d[GrantsPerStep];
  logic [GrantsPerStep-1:0] a_port_d;
  logic [      RegionW-1:0] a_region_d[GrantsPerStep];
  logic [        TypeW-1:0] a_type_d  [GrantsPerStep];
  logic [ SeedsPerPass-1:0] a_seeds_d [GrantsPerStep];

  always_comb begin
    for (int g = 0; g < GrantsPerStep; g++) begin
      logic [EngineW-1:0] grant;

      grant = EngineW'(32'(step_num_q) * GrantsPerStep + g);
      for (int t = 0; t < NumTokens; t++) begin
        hit[g][t] = step && token_valid_q[t] && 32'(slot_q[t] >> GrantShift) == 32'(step_num_q)
                    && (32'(slot_q[t]) & (GrantsPerStep - 1)) == g
                    && (UsedGrants == MaxGrants || 32'(slot_q[t]) < UsedGrants);
      end

      // Each output bit is the OR of the hits of the passes that set it, written as a reduction
      // so that it maps to a tree and not to a chain.
      a_valid_d[g] = |hit[g];
      for (int i = 0; i < PassW; i++) begin
        logic [NumTokens-1:0] mask;
        for (int t = 0; t < NumTokens; t++) begin
          mask[t] = ((t % PassesPerReq) >> i) % 2 == 1;
        end
        a_pass_d[g][i] = |(hit[g] & mask);
      end
      for (int i = 0; i < RegionW; i++) begin
        logic [NumTokens-1:0] mask;
        for (int t = 0; t < NumTokens; t++) begin
          mask[t] = ((t / PassesPerReq / NumTypes) >> i) % 2 == 1;
        end
        a_region_d[g][i] = |(hit[g] & mask);
      end
      for (int i = 0; i < TypeW; i++) begin
        logic [NumTokens-1:0] mask;
        for (int t = 0; t < NumTokens; t++) begin
          mask[t] = ((t / PassesPerReq % NumTypes) >> i) % 2 == 1;
        end
        a_type_d[g][i] = |(hit[g] & mask);
      end
      for (int k = 0; k < SeedsPerPass; k++) begin
        logic [NumTokens-1:0] mask;
        for (int t = 0; t < NumTokens; t++) begin
          mask[t] = (t % PassesPerReq) * SeedsPerPass + k
                    < 32'(eligible_q[t/RegionTokens][t/PassesPerReq%NumTypes]);
        end
        a_seeds_d[g][k] = |(hit[g] & mask);
      end
      a_engine_d[g] = (NumMatchEngines > 1) ? grant : '0;
      a_port_d[g]   = (NumMatchEngines > 1) && grant[0];
    end
  end

  logic [GrantsPerStep-1:0] a_valid_q;
  logic [      RegIdxW-1:0] a_region_q[GrantsPerStep];
  logic [     TypeIdxW-1:0] a_type_q  [GrantsPerStep];
  logic [        PassW-1:0] a_pass_q  [GrantsPerStep];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= '0;
    end else begin
      a_valid_q <= a_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < GrantsPerStep; g++) begin
      a_region_q[g] <= RegIdxW'(a_region_d[g]);
      a_type_q[g]   <= TypeIdxW'(a_type_d[g]);
    end
    a_pass_q <= a_pass_d;
  end

  // credit after each grant, against the pointer and credit of its region
  logic [WeightW-1:0] credit_left[GrantsPerStep];
  logic               advance    [GrantsPerStep];

  always_comb begin
    for (int g = 0; g < GrantsPerStep; g++) begin
      logic [WeightW-1:0] weight;
      logic [WeightW-1:0] credit;
      logic carried;
      logic [PassW-1:0] pass_in_quantum;

      weight = weight_q[a_type_q[g]];
      credit = credit_q[a_region_q[g]];
      carried = a_type_q[g] == ptr_q[a_region_q[g]] && credit != '0;
      pass_in_quantum = carried ? a_pass_q[g] - PassW'(credit) : a_pass_q[g];
      credit_left[g] = weight - WeightW'(pass_mod(pass_in_quantum, weight)) - 1'b1;
      if (carried && WeightW'(a_pass_q[g]) < credit) begin
        credit_left[g] = credit - WeightW'(a_pass_q[g]) - 1'b1;
      end
      advance[g] = credit_left[g] == '0
                   || PassCntW'(a_pass_q[g]) + 1'b1 == passes_q[a_region_q[g]][a_type_q[g]];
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
          if (a_valid_d[g] && 32'(a_port_d[g]) == p) begin
            grant_valid_q[p] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < GrantsPerCycle; p++) begin
      for (int g = 0; g < GrantsPerStep; g++) begin
        if (a_valid_d[g] && 32'(a_port_d[g]) == p) begin
          grant_q[p].page   <= page_q;
          grant_q[p].region <= a_region_d[g];
          grant_q[p].tidx   <= a_type_d[g];
          grant_q[p].index  <= {a_pass_d[g], PassBitW'(0)};
          grant_engine_q[p] <= a_engine_d[g];
          grant_seeds_q[p]  <= a_seeds_d[g];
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

  // passes granted per requester, and the state of each region after its last grant
  logic [NumRegions-1:0][NumTypes-1:0][PassCntW-1:0] granted_q;
  logic [NumRegions-1:0]                             last_valid_q;
  logic [NumRegions-1:0][TypeIdxW-1:0]               last_type_q;
  logic [NumRegions-1:0]                             last_advance_q;
  logic [NumRegions-1:0][ WeightW-1:0]               last_credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= '0;
      granted_q    <= '0;
    end else if (busy_q && phase_q == PhaseW'(PhasePrefix)) begin
      last_valid_q <= '0;
      granted_q    <= '0;
    end else begin
      for (int g = 0; g < GrantsPerStep; g++) begin
        if (a_valid_q[g]) begin
          granted_q[a_region_q[g]][a_type_q[g]] <= PassCntW'(a_pass_q[g]) + 1'b1;
          last_valid_q[a_region_q[g]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < GrantsPerStep; g++) begin
      if (a_valid_q[g]) begin
        last_type_q[a_region_q[g]]    <= a_type_q[g];
        last_advance_q[a_region_q[g]] <= advance[g];
        last_credit_q[a_region_q[g]]  <= credit_left[g];
      end
    end
  end

  // commit and report
  logic                               commit;
  logic                               done_q;
  logic [    SeedIdxW:0]              trunc_q      [NumRegions][NumTypes];

  // Cut the carried credit of each region to the weight of the seed type at its pointer at the
  // start, so the ranks are built from the cut value. A bank swap can lower that weight below
  // the credit, which would break the round bound.
  logic [NumRegions-1:0][WeightW-1:0] start_weight;
  logic [NumRegions-1:0][WeightW-1:0] ptr_weight;
  logic [NumRegions-1:0]              clamp;

  assign commit = busy_q && phase_q == PhaseW'(PhaseCommit);

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      start_weight[r] = (weight_i[ptr_q[r]] == '0) ? WeightW'(1) : weight_i[ptr_q[r]];
      ptr_weight[r]   = weight_q[ptr_q[r]];
      clamp[r]        = start_i && credit_q[r] > start_weight[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q    <= '0;
      credit_q <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= commit;
      for (int r = 0; r < NumRegions; r++) begin
        if (clamp[r]) begin
          credit_q[r] <= start_weight[r];
        end
        if (commit && last_valid_q[r]) begin
          if (last_advance_q[r]) begin
            ptr_q[r]    <= (32'(last_type_q[r]) == NumTypes - 1) ? '0 : last_type_q[r] + 1'b1;
            credit_q[r] <= '0;
          end else begin
            ptr_q[r]    <= last_type_q[r];
            credit_q[r] <= last_credit_q[r];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit) begin
      for (int r = 0; r < NumRegions; r++) begin
        for (int s = 0; s < NumTypes; s++) begin
          logic [SeedIdxW+PassBitW:0] granted_seeds;
          granted_seeds = (SeedIdxW + PassBitW + 1)'(granted_q[r][s]) << PassBitW;
          if (granted_seeds > (SeedIdxW + PassBitW + 1)'(eligible_q[r][s])) begin
            granted_seeds = (SeedIdxW + PassBitW + 1)'(eligible_q[r][s]);
          end
          trunc_q[r][s] <= count_q[r][s] - (SeedIdxW + 1)'(granted_seeds);
        end
      end
    end
  end

  // passes granted per seed type, summed over the regions as trees
  logic [GrantW-1:0] grants_q[NumTypes];

  always_ff @(posedge clk_i) begin
    if (commit) begin
      for (int s = 0; s < NumTypes; s++) begin
        logic [NumRegions-1:0][GrantW-1:0] sum;
        for (int r = 0; r < NumRegions; r++) begin
          sum[r] = GrantW'(granted_q[r][s]);
        end
        for (int l = 0; (1 << l) < NumRegions; l++) begin
          for (int r = 0; r + (1 << l) < NumRegions; r += 2 << l) begin
            sum[r] += sum[r+(1<<l)];
          end
        end
        grants_q[s] <= sum[0];
      end
    end
  end

  assign done_o   = done_q;
  assign grants_o = grants_q;
  assign trunc_o  = trunc_q;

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
  `GCT_ASSERT(grants_in_limit,
              step |-> 32'(step_num_q) * GrantsPerStep + GrantsPerStep <= MaxGrants)
  `GCT_COVER(credit_clamped, |clamp)

  for (genvar r = 0; r < NumRegions; r++) begin : g_check_region
    `GCT_ASSERT(credit_within_weight,
                busy_q && phase_q == PhaseW'(PhasePasses) |-> credit_q[r] <= ptr_weight[r])
    `GCT_ASSERT(pointer_in_range, 32'(ptr_q[r]) < NumTypes)
  end

  for (genvar g = 0; g < GrantsPerStep; g++) begin : g_check_grant
    logic [31:0] number;

    assign number = 32'(step_num_q) * GrantsPerStep + g;

    `GCT_ASSERT(grant_of_own_region, a_valid_d[g] |-> 32'(a_region_d[g]) == number % NumRegions)
    `GCT_ASSERT(granted_had_pending_pass,
                a_valid_q[g] |-> PassCntW'(a_pass_q[g]) < passes_q[a_region_q[g]][a_type_q[g]]
                                 && PassCntW'(a_pass_q[g]) >= granted_q[a_region_q[g]][a_type_q[g]])
    `GCT_ASSERT(credit_within_quantum,
                a_valid_q[g] |-> credit_left[g] < weight_q[a_type_q[g]]
                                 || (a_type_q[g] == ptr_q[a_region_q[g]]
                                     && credit_left[g] < credit_q[a_region_q[g]]))
  end

  for (genvar s = 0; s < NumTypes; s++) begin : g_check_type
    `GCT_ASSERT(weight_nonzero, start_i |-> weight_i[s] != '0)
  end

`ifndef SYNTHESIS
  // grants of its region seen by each pending requester since its last grant, against one round
  // of the region's seed types
  localparam int unsigned RoundMax = NumTypes * ((1 << WeightW) - 1);
  localparam int unsigned WaitW = $clog2(((RoundMax > MaxGrants) ? RoundMax : MaxGrants) + 1);

  logic [WaitW-1:0] round_grants;
  logic [WaitW-1:0] wait_q[NumRegions][NumTypes];

  always_comb begin
    round_grants = '0;
    for (int s = 0; s < NumTypes; s++) begin
      round_grants += WaitW'(weight_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumRegions; r++) begin
        for (int s = 0; s < NumTypes; s++) begin
          wait_q[r][s] <= '0;
        end
      end
    end else if (busy_q && phase_q == PhaseW'(PhasePrefix)) begin
      for (int r = 0; r < NumRegions; r++) begin
        for (int s = 0; s < NumTypes; s++) begin
          wait_q[r][s] <= '0;
        end
      end
    end else begin
      for (int r = 0; r < NumRegions; r++) begin
        for (int s = 0; s < NumTypes; s++) begin
          logic [WaitW-1:0] count;
          count = wait_q[r][s];
          for (int g = 0; g < GrantsPerStep; g++) begin
            if (a_valid_q[g] && 32'(a_region_q[g]) == r) begin
              count = (32'(a_type_q[g]) == s) ? '0 : count + 1'b1;
            end
          end
          wait_q[r][s] <= count;
        end
      end
    end
  end

  for (genvar r = 0; r < NumRegions; r++) begin : g_bound_region
    for (genvar s = 0; s < NumTypes; s++) begin : g_bound
      logic pending;
      logic granted_now;
      logic [WaitW-1:0] waited;

      assign pending = granted_q[r][s] < passes_q[r][s];

      // grants of the region ahead of this requester's grant in the current step
      always_comb begin
        granted_now = 1'b0;
        waited = wait_q[r][s];
        for (int g = 0; g < GrantsPerStep; g++) begin
          if (a_valid_q[g] && 32'(a_region_q[g]) == r && !granted_now) begin
            if (32'(a_type_q[g]) == s) begin
              granted_now = 1'b1;
            end else begin
              waited = waited + 1'b1;
            end
          end
        end
      end

      `GCT_ASSERT(granted_within_round,
                  busy_q && phase_q > PhaseW'(PhasePrefix) && pending |-> waited < round_grants)
      `GCT_COVER(round_bound_reached, granted_now && waited == round_grants - 1'b1)
    end
  end
`endif

endmodule
