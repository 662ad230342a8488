`include "gct_assert.svh"

module gct_const_regs
  import gct_pkg::*;
#(
    parameter int unsigned NumTypes = NumSeedTypes
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // table access
    input  logic                capture_i,
    input  logic                access_i,
    input  logic                write_i,
    input  logic [ApbAddrW-1:0] addr_i,
    // verilator lint_off UNUSEDSIGNAL
    // no table entry is wider than 24 bits
    input  logic [ApbDataW-1:0] wdata_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [ApbDataW-1:0] rdata_o,
    output logic                err_o,

    // swap
    input  logic       swap_req_i,
    input  logic       running_i,
    input  logic       slot_start_i,
    input  logic [1:0] bank_busy_i,
    output logic       active_o,
    output logic       event_bank_o,
    output logic       pending_o,
    output logic       shadow_writable_o,
    output logic [3:0] check_code_o,
    output logic       swap_done_o,
    output logic       swap_refused_o,

    output const_bank_t cfg_o[2]
);

  // table offsets within a bank
  localparam int unsigned BankBit = 13;
  localparam int unsigned OffsetW = BankBit;
  localparam int unsigned OffRadius = 'h0000;
  localparam int unsigned OffEdgeBand = 'h0018;
  localparam int unsigned OffZBand = 'h001C;
  localparam int unsigned OffMinLayers = 'h0020;
  localparam int unsigned OffChi2Tight = 'h0024;
  localparam int unsigned OffChi2Loose = 'h0028;
  localparam int unsigned OffQHits = 'h002C;
  localparam int unsigned OffWeight = 'h0040;
  localparam int unsigned OffCuts = 'h0080;
  localparam int unsigned OffGapRecip = 'h0200;
  localparam int unsigned OffWinPhi = 'h0800;
  localparam int unsigned OffWinZ = 'h0A00;
  localparam int unsigned OffMatchQuota = 'h0C00;
  localparam int unsigned OffFitQuota = 'h0E00;
  localparam int unsigned OffVarPhi = 'h1000;
  localparam int unsigned OffVarZ = 'h1020;
  localparam int unsigned OffCovInit = 'h1040;
  localparam int unsigned OffRegionCap = 'h1200;
  localparam int unsigned OffFitRecip = 'h1400;

  // row strides as powers of two
  localparam int unsigned WordShift = 2;
  localparam int unsigned CutShift = 5;
  localparam int unsigned GapShift = 7;
  localparam int unsigned WinShift = 5;
  localparam int unsigned QuotaShift = 6;
  localparam int unsigned CovShift = 5;
  localparam int unsigned NumCuts = 5;
  localparam int unsigned NumCov = 4;

  localparam int unsigned LayerIdxW = $clog2(NumLayers);
  localparam int unsigned TypeIdxW = $clog2(NumSeedTypesMax);
  localparam int unsigned GapIdxW = $clog2(GapEntries);
  localparam int unsigned RecipIdxW = $clog2(FitRecipEntries);
  localparam int unsigned CutIdxW = $clog2(NumCuts);
  localparam int unsigned CovIdxW = $clog2(NumCov);
  localparam int unsigned OuterW = RecipIdxW;
  localparam int unsigned InnerW = GapIdxW;

  // swap timing, in cycles after the request
  localparam int unsigned AgeW = 2;
  localparam logic [AgeW-1:0] CheckAge = AgeW'(2);
  localparam logic [AgeW-1:0] SwapAge = AgeW'(3);

  // check limits
  localparam int unsigned SumW = 8;
  localparam int unsigned RoundW = SumW + $clog2(NumRegions);
  localparam int unsigned NumCapPairs = NumRegions / 2;
  localparam logic [3:0] CodeFitQuota = 4'd1;
  localparam logic [3:0] CodeWeight = 4'd2;
  localparam logic [3:0] CodeRegionCap = 4'd3;

  typedef enum logic [4:0] {
    TBL_NONE,
    TBL_RADIUS,
    TBL_EDGE_BAND,
    TBL_Z_BAND,
    TBL_MIN_LAYERS,
    TBL_Q_CHI2_TIGHT,
    TBL_Q_CHI2_LOOSE,
    TBL_Q_HITS,
    TBL_WEIGHT,
    TBL_CUTS,
    TBL_GAP_RECIP,
    TBL_WIN_PHI,
    TBL_WIN_Z,
    TBL_MATCH_QUOTA,
    TBL_FIT_QUOTA,
    TBL_VAR_PHI,
    TBL_VAR_Z,
    TBL_COV_INIT,
    TBL_REGION_CAP,
    TBL_FIT_RECIP
  } table_e;

  typedef struct packed {
    table_e            table_id;
    logic [OuterW-1:0] outer;
    logic [InnerW-1:0] inner;
  } entry_t;

  // true when offset lies in a table of rows x cols words, rows 1 << shift bytes apart
  function automatic logic in_table(input logic [OffsetW-1:0] offset, input int unsigned base,
                                    input int unsigned shift, input int unsigned rows,
                                    input int unsigned cols);
    logic [OffsetW-1:0] rel;
    logic [OffsetW-1:0] column;
    rel = offset - OffsetW'(base);
    column = (rel & OffsetW'((1 << shift) - 1)) >> WordShift;
    return (32'(offset) >= base) && (32'(rel >> shift) < rows) && (32'(column) < cols)
        && (offset[WordShift-1:0] == '0);
  endfunction

  function automatic entry_t locate(input logic [OffsetW-1:0] offset, input table_e table_id,
                                    input logic [OffsetW-1:0] base, input int unsigned shift);
    logic [OffsetW-1:0] rel;
    entry_t entry;
    rel = offset - base;
    entry.table_id = table_id;
    entry.outer = OuterW'(rel >> shift);
    entry.inner = InnerW'((rel & OffsetW'((1 << shift) - 1)) >> WordShift);
    return entry;
  endfunction

  const_bank_t                                                           bank_q            [2];
  logic                                                                  active_q;
  logic                                                                  pending_q;
  logic        [           AgeW-1:0]                                     age_q;
  logic        [                3:0]                                     code_q;
  logic        [       ApbDataW-1:0]                                     rdata_q;

  logic        [        OffsetW-1:0]                                     offset;
  logic                                                                  bank_sel;
  entry_t                                                                entry;
  logic        [                1:0]                                     in_use;
  logic        [       ApbDataW-1:0]                                     rdata;
  logic                                                                  table_we;
  logic        [     NumRegions-1:0][NumSeedTypesMax-1:0][FitQuotaW-1:0] shadow_fit_quota;
  logic        [NumSeedTypesMax-1:0][        WeightW-1:0]                shadow_weight;
  logic        [     NumRegions-1:0][     RegionCapW-1:0]                shadow_region_cap;

  logic                                                                  swap_accept;
  logic                                                                  check_due;
  logic                                                                  refuse;
  logic                                                                  apply;
  logic                                                                  active_now;

  logic        [     NumRegions-1:0][           SumW-1:0]                fit_sum_q;
  logic                                                                  weight_zero_q;
  logic        [           SumW-1:0]                                     weight_sum_q;
  logic        [    NumCapPairs-1:0][           SumW-1:0]                cap_pair_q;
  logic        [                3:0]                                     check_q;
  logic        [                3:0]                                     check;

  // address decode
  assign offset   = addr_i[OffsetW-1:0];
  assign bank_sel = addr_i[BankBit];

  always_comb begin
    entry = '{table_id: TBL_NONE, outer: '0, inner: '0};
    if (in_table(offset, OffRadius, WordShift, NumLayers, 1)) begin
      entry = locate(offset, TBL_RADIUS, OffsetW'(OffRadius), WordShift);
    end else if (in_table(offset, OffEdgeBand, WordShift, 1, 1)) begin
      entry = locate(offset, TBL_EDGE_BAND, OffsetW'(OffEdgeBand), WordShift);
    end else if (in_table(offset, OffZBand, WordShift, 1, 1)) begin
      entry = locate(offset, TBL_Z_BAND, OffsetW'(OffZBand), WordShift);
    end else if (in_table(offset, OffMinLayers, WordShift, 1, 1)) begin
      entry = locate(offset, TBL_MIN_LAYERS, OffsetW'(OffMinLayers), WordShift);
    end else if (in_table(offset, OffChi2Tight, WordShift, 1, 1)) begin
      entry = locate(offset, TBL_Q_CHI2_TIGHT, OffsetW'(OffChi2Tight), WordShift);
    end else if (in_table(offset, OffChi2Loose, WordShift, 1, 1)) begin
      entry = locate(offset, TBL_Q_CHI2_LOOSE, OffsetW'(OffChi2Loose), WordShift);
    end else if (in_table(offset, OffQHits, WordShift, 1, 1)) begin
      entry = locate(offset, TBL_Q_HITS, OffsetW'(OffQHits), WordShift);
    end else if (in_table(offset, OffWeight, WordShift, NumSeedTypesMax, 1)) begin
      entry = locate(offset, TBL_WEIGHT, OffsetW'(OffWeight), WordShift);
    end else if (in_table(offset, OffCuts, CutShift, NumSeedTypesMax, NumCuts)) begin
      entry = locate(offset, TBL_CUTS, OffsetW'(OffCuts), CutShift);
    end else if (in_table(offset, OffGapRecip, GapShift, NumSeedTypesMax, GapEntries)) begin
      entry = locate(offset, TBL_GAP_RECIP, OffsetW'(OffGapRecip), GapShift);
    end else if (in_table(offset, OffWinPhi, WinShift, NumSeedTypesMax, NumLayers)) begin
      entry = locate(offset, TBL_WIN_PHI, OffsetW'(OffWinPhi), WinShift);
    end else if (in_table(offset, OffWinZ, WinShift, NumSeedTypesMax, NumLayers)) begin
      entry = locate(offset, TBL_WIN_Z, OffsetW'(OffWinZ), WinShift);
    end else if (in_table(offset, OffMatchQuota, QuotaShift, NumRegions, NumSeedTypesMax)) begin
      entry = locate(offset, TBL_MATCH_QUOTA, OffsetW'(OffMatchQuota), QuotaShift);
    end else if (in_table(offset, OffFitQuota, QuotaShift, NumRegions, NumSeedTypesMax)) begin
      entry = locate(offset, TBL_FIT_QUOTA, OffsetW'(OffFitQuota), QuotaShift);
    end else if (in_table(offset, OffVarPhi, WordShift, NumLayers, 1)) begin
      entry = locate(offset, TBL_VAR_PHI, OffsetW'(OffVarPhi), WordShift);
    end else if (in_table(offset, OffVarZ, WordShift, NumLayers, 1)) begin
      entry = locate(offset, TBL_VAR_Z, OffsetW'(OffVarZ), WordShift);
    end else if (in_table(offset, OffCovInit, CovShift, NumSeedTypesMax, NumCov)) begin
      entry = locate(offset, TBL_COV_INIT, OffsetW'(OffCovInit), CovShift);
    end else if (in_table(offset, OffRegionCap, WordShift, NumRegions, 1)) begin
      entry = locate(offset, TBL_REGION_CAP, OffsetW'(OffRegionCap), WordShift);
    end else if (in_table(offset, OffFitRecip, WordShift, FitRecipEntries, 1)) begin
      entry = locate(offset, TBL_FIT_RECIP, OffsetW'(OffFitRecip), WordShift);
    end
  end

  // read path, captured while psel is high because the address is stable from the setup phase
  always_comb begin
    const_bank_t bank;
    logic [TypeIdxW-1:0] stype;
    bank  = bank_q[bank_sel];
    stype = entry.outer[TypeIdxW-1:0];
    rdata = '0;
    unique case (entry.table_id)
      TBL_RADIUS: rdata = ApbDataW'(bank.radius[entry.outer[LayerIdxW-1:0]]);
      TBL_EDGE_BAND: rdata = ApbDataW'(bank.edge_band);
      TBL_Z_BAND: rdata = ApbDataW'(bank.z_band);
      TBL_MIN_LAYERS: rdata = ApbDataW'(bank.min_layers);
      TBL_Q_CHI2_TIGHT: rdata = ApbDataW'(bank.q_chi2_tight);
      TBL_Q_CHI2_LOOSE: rdata = ApbDataW'(bank.q_chi2_loose);
      TBL_Q_HITS: rdata = ApbDataW'(bank.q_hits);
      TBL_WEIGHT: rdata = ApbDataW'(bank.weight[stype]);
      TBL_CUTS: begin
        unique case (entry.inner[CutIdxW-1:0])
          3'd0: rdata = ApbDataW'(bank.pair_dphi[stype]);
          3'd1: rdata = ApbDataW'(bank.pair_dz[stype]);
          3'd2: rdata = ApbDataW'(bank.gap_base[stype]);
          3'd3: rdata = ApbDataW'(bank.rinv_max[stype]);
          default: rdata = ApbDataW'(bank.z0_max[stype]);
        endcase
      end
      TBL_GAP_RECIP: rdata = ApbDataW'(bank.gap_recip[stype][entry.inner]);
      TBL_WIN_PHI: rdata = ApbDataW'(bank.win_phi[stype][entry.inner[LayerIdxW-1:0]]);
      TBL_WIN_Z: rdata = ApbDataW'(bank.win_z[stype][entry.inner[LayerIdxW-1:0]]);
      TBL_MATCH_QUOTA: begin
        rdata = ApbDataW'(bank.match_quota[entry.outer[RegionW-1:0]][entry.inner[TypeIdxW-1:0]]);
      end
      TBL_FIT_QUOTA: begin
        rdata = ApbDataW'(bank.fit_quota[entry.outer[RegionW-1:0]][entry.inner[TypeIdxW-1:0]]);
      end
      TBL_VAR_PHI: rdata = ApbDataW'(bank.var_phi[entry.outer[LayerIdxW-1:0]]);
      TBL_VAR_Z: rdata = ApbDataW'(bank.var_z[entry.outer[LayerIdxW-1:0]]);
      TBL_COV_INIT: rdata = ApbDataW'(bank.cov_init[stype][entry.inner[CovIdxW-1:0]]);
      TBL_REGION_CAP: rdata = ApbDataW'(bank.region_cap[entry.outer[RegionW-1:0]]);
      TBL_FIT_RECIP: rdata = ApbDataW'(bank.fit_recip[entry.outer]);
      default: rdata = '0;
    endcase
  end

  // read data is a data path register and is left out of reset, so that an access
  // waiting in reset still returns the table contents
  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      rdata_q <= rdata;
    end
  end

  // in-use rule
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      in_use[b] = (active_q == 1'(b)) | (pending_q & (active_q != 1'(b))) | bank_busy_i[b];
    end
  end

  assign err_o = (entry.table_id == TBL_NONE) | (write_i & in_use[bank_sel]);
  assign table_we = access_i & write_i & !err_o;

  // table writes
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q[b] <= gct_const_pkg::DefaultConsts;
      end else if (table_we && (bank_sel == 1'(b))) begin
        unique case (entry.table_id)
          TBL_RADIUS: bank_q[b].radius[entry.outer[LayerIdxW-1:0]] <= wdata_i[RadiusW-1:0];
          TBL_EDGE_BAND: bank_q[b].edge_band <= wdata_i[PhiLocalW-2:0];
          TBL_Z_BAND: bank_q[b].z_band <= wdata_i[ZW-2:0];
          TBL_MIN_LAYERS: bank_q[b].min_layers <= wdata_i[2:0];
          TBL_Q_CHI2_TIGHT: bank_q[b].q_chi2_tight <= wdata_i[Chi2W-1:0];
          TBL_Q_CHI2_LOOSE: bank_q[b].q_chi2_loose <= wdata_i[Chi2W-1:0];
          TBL_Q_HITS: bank_q[b].q_hits <= wdata_i[2:0];
          TBL_WEIGHT: bank_q[b].weight[entry.outer[TypeIdxW-1:0]] <= wdata_i[WeightW-1:0];
          TBL_CUTS: begin
            unique case (entry.inner[CutIdxW-1:0])
              3'd0: bank_q[b].pair_dphi[entry.outer[TypeIdxW-1:0]] <= wdata_i[WindowW-1:0];
              3'd1: bank_q[b].pair_dz[entry.outer[TypeIdxW-1:0]] <= wdata_i[WindowW-1:0];
              3'd2: bank_q[b].gap_base[entry.outer[TypeIdxW-1:0]] <= wdata_i[GapBaseW-1:0];
              3'd3: bank_q[b].rinv_max[entry.outer[TypeIdxW-1:0]] <= wdata_i[CutW-1:0];
              default: bank_q[b].z0_max[entry.outer[TypeIdxW-1:0]] <= wdata_i[CutW-1:0];
            endcase
          end
          TBL_GAP_RECIP: begin
            bank_q[b].gap_recip[entry.outer[TypeIdxW-1:0]][entry.inner] <= wdata_i[RecipW-1:0];
          end
          TBL_WIN_PHI: begin
            bank_q[b].win_phi[entry.outer[TypeIdxW-1:0]][entry.inner[LayerIdxW-1:0]] <=
                wdata_i[WindowW-1:0];
          end
          TBL_WIN_Z: begin
            bank_q[b].win_z[entry.outer[TypeIdxW-1:0]][entry.inner[LayerIdxW-1:0]] <=
                wdata_i[WindowW-1:0];
          end
          TBL_MATCH_QUOTA: begin
            bank_q[b].match_quota[entry.outer[RegionW-1:0]][entry.inner[TypeIdxW-1:0]] <=
                wdata_i[MatchQuotaW-1:0];
          end
          TBL_FIT_QUOTA: begin
            bank_q[b].fit_quota[entry.outer[RegionW-1:0]][entry.inner[TypeIdxW-1:0]] <=
                wdata_i[FitQuotaW-1:0];
          end
          TBL_VAR_PHI: bank_q[b].var_phi[entry.outer[LayerIdxW-1:0]] <= wdata_i[CovW-1:0];
          TBL_VAR_Z: bank_q[b].var_z[entry.outer[LayerIdxW-1:0]] <= wdata_i[CovW-1:0];
          TBL_COV_INIT: begin
            bank_q[b].cov_init[entry.outer[TypeIdxW-1:0]][entry.inner[CovIdxW-1:0]] <=
                wdata_i[CovW-1:0];
          end
          TBL_REGION_CAP: begin
            bank_q[b].region_cap[entry.outer[RegionW-1:0]] <= wdata_i[RegionCapW-1:0];
          end
          TBL_FIT_RECIP: bank_q[b].fit_recip[entry.outer] <= wdata_i[RecipW-1:0];
          default: ;
        endcase
      end
    end
  end

  // constants check, two stages on the shadow bank
  assign shadow_fit_quota = bank_q[!active_q].fit_quota;
  assign shadow_weight = bank_q[!active_q].weight;
  assign shadow_region_cap = bank_q[!active_q].region_cap;

  always_ff @(posedge clk_i) begin
    logic [SumW-1:0] weight_sum;
    logic weight_zero;
    for (int r = 0; r < NumRegions; r++) begin
      logic [SumW-1:0] fit_sum;
      fit_sum = '0;
      for (int s = 0; s < NumTypes; s++) begin
        fit_sum = fit_sum + SumW'(shadow_fit_quota[r][s]);
      end
      fit_sum_q[r] <= fit_sum;
    end

    weight_sum  = '0;
    weight_zero = 1'b0;
    for (int s = 0; s < NumTypes; s++) begin
      weight_sum  = weight_sum + SumW'(shadow_weight[s]);
      weight_zero = weight_zero | (shadow_weight[s] == '0);
    end
    weight_sum_q  <= weight_sum;
    weight_zero_q <= weight_zero;

    for (int p = 0; p < NumCapPairs; p++) begin
      cap_pair_q[p] <= SumW'(shadow_region_cap[2*p]) + SumW'(shadow_region_cap[2*p+1]);
    end
  end

  always_comb begin
    logic fit_over;
    logic [RoundW-1:0] cap_sum;
    fit_over = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      fit_over = fit_over | (fit_sum_q[r] > SumW'(ThreadsPerLane));
    end
    cap_sum = '0;
    for (int p = 0; p < NumCapPairs; p++) begin
      cap_sum = cap_sum + RoundW'(cap_pair_q[p]);
    end
    if (fit_over) begin
      check = CodeFitQuota;
    end else if (weight_zero_q || (RoundW'(NumRegions) * RoundW'(weight_sum_q) > RoundW'(MatchPasses)))
        begin
      check = CodeWeight;
    end else if (cap_sum > RoundW'(MaxTracks)) begin
      check = CodeRegionCap;
    end else begin
      check = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    check_q <= check;
  end

  // swap request, check verdict and exchange
  assign swap_accept = swap_req_i & !pending_q;
  assign check_due = pending_q & (age_q == CheckAge);
  assign refuse = check_due & (check_q != '0);
  assign apply = pending_q & (age_q == SwapAge) & (!running_i | slot_start_i);
  assign active_now = active_q ^ apply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      pending_q <= 1'b0;
      age_q     <= '0;
      code_q    <= '0;
    end else begin
      active_q <= active_now;

      if (swap_accept) begin
        pending_q <= 1'b1;
        age_q     <= AgeW'(1);
      end else if (refuse || apply) begin
        pending_q <= 1'b0;
      end else if (pending_q && (age_q != SwapAge)) begin
        age_q <= age_q + 1'b1;
      end

      if (refuse) begin
        code_q <= check_q;
      end else if (apply) begin
        code_q <= '0;
      end
    end
  end

  assign rdata_o = rdata_q;
  assign active_o = active_q;
  assign event_bank_o = active_now;
  assign pending_o = pending_q;
  assign shadow_writable_o = !in_use[!active_q];
  assign check_code_o = code_q;
  assign swap_done_o = apply;
  assign swap_refused_o = refuse;
  assign cfg_o = bank_q;

  `GCT_ASSERT(active_bank_in_use, in_use[active_q])
  `GCT_ASSERT(no_write_in_use, table_we |-> !in_use[bank_sel])
  `GCT_ASSERT(refuse_or_apply, !(refuse && apply))
  `GCT_ASSERT(apply_after_check, apply |-> pending_q && age_q == SwapAge)
  `GCT_ASSERT(shadow_stable_while_pending, pending_q && !apply |=> $stable(shadow_fit_quota)
                                           && $stable(shadow_weight) && $stable(shadow_region_cap))

endmodule
