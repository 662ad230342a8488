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

    output const_wr_t const_wr_o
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
  localparam int unsigned OffCovInitD0 = 'h1050;
  localparam int unsigned OffD0Proj = 'h1800;
  localparam int unsigned OffTripGain = 'h1880;

  // row strides as powers of two
  localparam int unsigned WordShift = 2;
  localparam int unsigned CutShift = 5;
  localparam int unsigned GapShift = 7;
  localparam int unsigned WinShift = 5;
  localparam int unsigned QuotaShift = 6;
  localparam int unsigned CovShift = 5;

  localparam int unsigned LayerIdxW = $clog2(NumLayers);
  localparam int unsigned TypeIdxW = $clog2(NumSeedTypesMax);
  localparam int unsigned GapIdxW = $clog2(GapEntries);
  localparam int unsigned RecipIdxW = $clog2(FitRecipEntries);
  localparam int unsigned CutIdxW = $clog2(NumCuts);
  localparam int unsigned CovIdxW = $clog2(NumCovInit);
  localparam int unsigned OuterW = RecipIdxW;
  localparam int unsigned InnerW = GapIdxW;

  // tables of the displaced build, columns 5 to 7 of the cut rows and the gains in rows 8 to 10
  localparam bit Displaced = NumTypes > FirstTripletType;
  localparam int unsigned FirstTripCut = NumCuts;
  localparam int unsigned CutCols = NumCuts + NumTripCuts;
  localparam const_bank_t Defaults = gct_const_pkg::default_consts(NumTypes);

  // read-back ram, the words of one bank back to back and the bank in the lowest address bit
  localparam int unsigned WordRadius = 0;
  localparam int unsigned WordEdgeBand = WordRadius + NumLayers;
  localparam int unsigned WordZBand = WordEdgeBand + 1;
  localparam int unsigned WordMinLayers = WordZBand + 1;
  localparam int unsigned WordChi2Tight = WordMinLayers + 1;
  localparam int unsigned WordChi2Loose = WordChi2Tight + 1;
  localparam int unsigned WordQHits = WordChi2Loose + 1;
  localparam int unsigned WordWeight = WordQHits + 1;
  localparam int unsigned WordCuts = WordWeight + NumSeedTypesMax;
  localparam int unsigned WordWinPhi = WordCuts + NumSeedTypesMax * NumCuts;
  localparam int unsigned WordWinZ = WordWinPhi + NumSeedTypesMax * NumLayers;
  localparam int unsigned WordMatchQuota = WordWinZ + NumSeedTypesMax * NumLayers;
  localparam int unsigned WordFitQuota = WordMatchQuota + NumRegions * NumSeedTypesMax;
  localparam int unsigned WordVarPhi = WordFitQuota + NumRegions * NumSeedTypesMax;
  localparam int unsigned WordVarZ = WordVarPhi + NumLayers;
  localparam int unsigned WordCovInit = WordVarZ + NumLayers;
  localparam int unsigned WordRegionCap = WordCovInit + NumSeedTypesMax * NumCovInit;
  localparam int unsigned WordGapRecip = WordRegionCap + NumRegions;
  localparam int unsigned WordFitRecip = WordGapRecip + NumSeedTypesMax * GapEntries;
  localparam int unsigned WordTripCuts = WordFitRecip + FitRecipEntries;
  localparam int unsigned WordTripGain = WordTripCuts + NumTripletTypes * NumTripCuts;
  localparam int unsigned WordCovInitD0 = WordTripGain + NumTripletTypes * NumTripGains;
  localparam int unsigned WordD0Proj = WordCovInitD0 + NumSeedTypesMax;
  localparam int unsigned DisplacedWords = WordD0Proj + NumLayers - WordTripCuts;
  localparam int unsigned BankWords = WordTripCuts + (Displaced ? DisplacedWords : 0);
  localparam int unsigned WordW = $clog2(BankWords);
  localparam int unsigned RamDepth = 2 * BankWords;
  localparam int unsigned RamAddrW = $clog2(RamDepth);

  // swap timing, in cycles after the request
  localparam int unsigned AgeW = 2;
  localparam logic [AgeW-1:0] CheckAge = AgeW'(2);
  localparam logic [AgeW-1:0] SwapAge = AgeW'(3);

  // check limits
  localparam int unsigned SumW = 8;
  localparam int unsigned RoundW = SumW + $clog2(NumRegions);
  localparam int unsigned NumCapPairs = NumRegions / 2;
  localparam int unsigned PassesPerReq = SeedsPerEngine / SeedsPerPass;
  localparam int unsigned RegionGrants = MatchPasses / NumRegions;
  localparam bit ShareCheck = NumTypes * PassesPerReq > RegionGrants;
  localparam int unsigned MaxRounds = RegionGrants / NumTypes;
  localparam int unsigned RestW = $clog2(RegionGrants + 1);
  localparam int unsigned ShareW = $clog2((MaxRounds + 1) * ((1 << WeightW) - 1) + 1);
  localparam logic [3:0] CodeFitQuota = 4'd1;
  localparam logic [3:0] CodeWeight = 4'd2;
  localparam logic [3:0] CodeRegionCap = 4'd3;
  localparam logic [3:0] CodeShare = 4'd4;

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

  // word of an entry in a bank of the read-back ram, tables packed back to back
  function automatic logic [WordW-1:0] word_of(input entry_t entry);
    logic [WordW-1:0] outer;
    logic [WordW-1:0] inner;
    outer = WordW'(entry.outer);
    inner = WordW'(entry.inner);
    unique case (entry.table_id)
      TBL_RADIUS: return WordW'(WordRadius) + outer;
      TBL_EDGE_BAND: return WordW'(WordEdgeBand);
      TBL_Z_BAND: return WordW'(WordZBand);
      TBL_MIN_LAYERS: return WordW'(WordMinLayers);
      TBL_Q_CHI2_TIGHT: return WordW'(WordChi2Tight);
      TBL_Q_CHI2_LOOSE: return WordW'(WordChi2Loose);
      TBL_Q_HITS: return WordW'(WordQHits);
      TBL_WEIGHT: return WordW'(WordWeight) + outer;
      TBL_CUTS: begin
        if (Displaced && 32'(entry.inner) >= FirstTripCut) begin
          return WordW'(WordTripCuts) + (outer - WordW'(FirstTripletType)) * WordW'(NumTripCuts)
                 + inner - WordW'(FirstTripCut);
        end
        return WordW'(WordCuts) + outer * WordW'(NumCuts) + inner;
      end
      TBL_WIN_PHI: return WordW'(WordWinPhi) + outer * WordW'(NumLayers) + inner;
      TBL_WIN_Z: return WordW'(WordWinZ) + outer * WordW'(NumLayers) + inner;
      TBL_MATCH_QUOTA: return WordW'(WordMatchQuota) + outer * WordW'(NumSeedTypesMax) + inner;
      TBL_FIT_QUOTA: return WordW'(WordFitQuota) + outer * WordW'(NumSeedTypesMax) + inner;
      TBL_VAR_PHI: return WordW'(WordVarPhi) + outer;
      TBL_VAR_Z: return WordW'(WordVarZ) + outer;
      TBL_COV_INIT: begin
        if (Displaced && 32'(entry.inner) >= NumCovInit) begin
          return WordW'(WordCovInitD0) + outer;
        end
        return WordW'(WordCovInit) + outer * WordW'(NumCovInit) + inner;
      end
      TBL_TRIP_GAIN: begin
        return WordW'(WordTripGain) + (outer - WordW'(FirstTripletType)) * WordW'(NumTripGains)
               + inner;
      end
      TBL_D0_PROJ: return WordW'(WordD0Proj) + outer;
      TBL_REGION_CAP: return WordW'(WordRegionCap) + outer;
      TBL_GAP_RECIP: return WordW'(WordGapRecip) + outer * WordW'(GapEntries) + inner;
      TBL_FIT_RECIP: return WordW'(WordFitRecip) + outer;
      default: return '0;
    endcase
  endfunction

  // entry of a bank, right aligned
  function automatic logic [ConstDataW-1:0] read_entry(input const_bank_t bank,
                                                       input entry_t entry);
    logic [TypeIdxW-1:0] stype;
    stype = entry.outer[TypeIdxW-1:0];
    unique case (entry.table_id)
      TBL_RADIUS: return ConstDataW'(bank.radius[entry.outer[LayerIdxW-1:0]]);
      TBL_EDGE_BAND: return ConstDataW'(bank.edge_band);
      TBL_Z_BAND: return ConstDataW'(bank.z_band);
      TBL_MIN_LAYERS: return ConstDataW'(bank.min_layers);
      TBL_Q_CHI2_TIGHT: return ConstDataW'(bank.q_chi2_tight);
      TBL_Q_CHI2_LOOSE: return ConstDataW'(bank.q_chi2_loose);
      TBL_Q_HITS: return ConstDataW'(bank.q_hits);
      TBL_WEIGHT: return ConstDataW'(bank.weight[stype]);
      TBL_CUTS: begin
        if (Displaced && 32'(entry.inner) >= FirstTripCut) begin
          unique case (entry.inner[CutIdxW-1:0])
            3'd5: return ConstDataW'(gct_const_pkg::DefaultTripConsts.trip_dphi[stype]);
            3'd6: return ConstDataW'(gct_const_pkg::DefaultTripConsts.trip_dz[stype]);
            default: return ConstDataW'(gct_const_pkg::DefaultTripConsts.d0_max[stype]);
          endcase
        end
        unique case (entry.inner[CutIdxW-1:0])
          3'd0: return ConstDataW'(bank.pair_dphi[stype]);
          3'd1: return ConstDataW'(bank.pair_dz[stype]);
          3'd2: return ConstDataW'(bank.gap_base[stype]);
          3'd3: return ConstDataW'(bank.rinv_max[stype]);
          default: return ConstDataW'(bank.z0_max[stype]);
        endcase
      end
      TBL_GAP_RECIP: return ConstDataW'(bank.gap_recip[stype][entry.inner]);
      TBL_WIN_PHI: return ConstDataW'(bank.win_phi[stype][entry.inner[LayerIdxW-1:0]]);
      TBL_WIN_Z: return ConstDataW'(bank.win_z[stype][entry.inner[LayerIdxW-1:0]]);
      TBL_MATCH_QUOTA: begin
        return ConstDataW'(bank.match_quota[entry.outer[RegionW-1:0]][entry.inner[TypeIdxW-1:0]]);
      end
      TBL_FIT_QUOTA: begin
        return ConstDataW'(bank.fit_quota[entry.outer[RegionW-1:0]][entry.inner[TypeIdxW-1:0]]);
      end
      TBL_VAR_PHI: return ConstDataW'(bank.var_phi[entry.outer[LayerIdxW-1:0]]);
      TBL_VAR_Z: return ConstDataW'(bank.var_z[entry.outer[LayerIdxW-1:0]]);
      TBL_COV_INIT: begin
        if (Displaced && 32'(entry.inner) >= NumCovInit) begin
          return ConstDataW'(gct_const_pkg::DisplacedCovInitD0[stype]);
        end
        return ConstDataW'(bank.cov_init[stype][entry.inner[CovIdxW-1:0]]);
      end
      TBL_TRIP_GAIN: begin
        unique case (entry.inner[1:0])
          2'd0: return ConstDataW'(gct_const_pkg::DefaultTripConsts.d0_gain[stype]);
          2'd1: return ConstDataW'(gct_const_pkg::DefaultTripConsts.rinv_corr[stype]);
          default: return ConstDataW'(gct_const_pkg::DefaultTripConsts.phi0_corr[stype]);
        endcase
      end
      TBL_D0_PROJ: return ConstDataW'(gct_const_pkg::DisplacedD0Proj[entry.outer[LayerIdxW-1:0]]);
      TBL_REGION_CAP: return ConstDataW'(bank.region_cap[entry.outer[RegionW-1:0]]);
      TBL_FIT_RECIP: return ConstDataW'(bank.fit_recip[entry.outer]);
      default: return '0;
    endcase
  endfunction

  // bits of an entry
  // verilator lint_off UNUSEDSIGNAL
  // the width depends on the table and the column alone
  function automatic int unsigned entry_width(input entry_t entry);
    unique case (entry.table_id)
      TBL_RADIUS: return RadiusW;
      TBL_EDGE_BAND: return PhiLocalW - 1;
      TBL_Z_BAND: return ZW - 1;
      TBL_MIN_LAYERS, TBL_Q_HITS: return 3;
      TBL_Q_CHI2_TIGHT, TBL_Q_CHI2_LOOSE: return Chi2W;
      TBL_WEIGHT: return WeightW;
      TBL_CUTS: begin
        if (Displaced && 32'(entry.inner) >= FirstTripCut) begin
          return (entry.inner[CutIdxW-1:0] == 3'd7) ? CutW : WindowW;
        end
        unique case (entry.inner[CutIdxW-1:0])
          3'd0, 3'd1: return WindowW;
          3'd2: return GapBaseW;
          default: return CutW;
        endcase
      end
      TBL_GAP_RECIP, TBL_FIT_RECIP: return RecipW;
      TBL_WIN_PHI, TBL_WIN_Z: return WindowW;
      TBL_MATCH_QUOTA: return MatchQuotaW;
      TBL_FIT_QUOTA: return FitQuotaW;
      TBL_VAR_PHI, TBL_VAR_Z, TBL_COV_INIT: return CovW;
      TBL_REGION_CAP: return RegionCapW;
      TBL_TRIP_GAIN: return TripGainW;
      TBL_D0_PROJ: return D0ProjW;
      default: return 0;
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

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

  logic                                                                  active_q;
  logic                                                                  pending_q;
  logic        [           AgeW-1:0]                                     age_q;
  logic        [                3:0]                                     code_q;

  logic        [        OffsetW-1:0]                                     offset;
  logic                                                                  bank_sel;
  logic                                                                  bank_sel_q;
  logic                                                                  unmapped_q;
  entry_t                                                                entry;
  logic        [                1:0]                                     in_use;
  logic                                                                  table_we;
  logic        [     ConstDataW-1:0]                                     wdata;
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
  logic        [       NumTypes-1:0][        WeightW-1:0]                weight_q;
  logic                                                                  fit_over_q;
  logic                                                                  weight_over_q;
  logic                                                                  cap_over_q;
  logic                                                                  share_over;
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
    end else if (in_table(offset, OffCovInit, CovShift, NumSeedTypesMax, NumCovInit)) begin
      entry = locate(offset, TBL_COV_INIT, OffsetW'(OffCovInit), CovShift);
    end else if (in_table(offset, OffRegionCap, WordShift, NumRegions, 1)) begin
      entry = locate(offset, TBL_REGION_CAP, OffsetW'(OffRegionCap), WordShift);
    end else if (in_table(offset, OffFitRecip, WordShift, FitRecipEntries, 1)) begin
      entry = locate(offset, TBL_FIT_RECIP, OffsetW'(OffFitRecip), WordShift);
    end else if (Displaced) begin
      if (in_table(offset, OffCuts, CutShift, NumSeedTypesMax, CutCols)) begin
        entry = locate(offset, TBL_CUTS, OffsetW'(OffCuts), CutShift);
      end else if (in_table(offset, OffCovInitD0, CovShift, NumSeedTypesMax, 1)) begin
        entry = locate(offset, TBL_COV_INIT, OffsetW'(OffCovInit), CovShift);
      end else if (in_table(offset, OffD0Proj, WordShift, NumLayers, 1)) begin
        entry = locate(offset, TBL_D0_PROJ, OffsetW'(OffD0Proj), WordShift);
      end else if (in_table(offset, OffTripGain, CutShift, NumSeedTypesMax, NumTripGains)) begin
        entry = locate(offset, TBL_TRIP_GAIN, OffsetW'(OffTripGain), CutShift);
      end
      // the triplet tables hold rows 8 to 10 alone
      if ((entry.table_id == TBL_CUTS && 32'(entry.inner) >= FirstTripCut
           || entry.table_id == TBL_TRIP_GAIN) && 32'(entry.outer) < FirstTripletType) begin
        entry = '{table_id: TBL_NONE, outer: '0, inner: '0};
      end
    end
  end

  // in-use rule
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      in_use[b] = (active_q == 1'(b)) | (pending_q & (active_q != 1'(b))) | bank_busy_i[b];
    end
  end

  // the error takes the decode of the cycle before, as the response of the control unit does
  always_ff @(posedge clk_i) begin
    unmapped_q <= entry.table_id == TBL_NONE;
    bank_sel_q <= bank_sel;
  end

  assign err_o = unmapped_q | (write_i & in_use[bank_sel_q]);
  assign table_we = access_i & write_i & !err_o;
  assign wdata = ConstDataW'(wdata_i) & ((ConstDataW'(1) << entry_width(entry)) - 1'b1);

  // read-back ram
  // The ram has no reset, so every word carries a loaded bit that reset clears, and a word that
  // was never written since reset reads as its default from the constant set.
  logic [RamAddrW-1:0] ram_addr;
  logic                ram_req;
  logic [ConstDataW-1:0] ram_rdata;
  logic [RamDepth-1:0] loaded_q;
  logic                read_loaded_q;
  logic [ConstDataW-1:0] read_default_q;

  // reads follow psel, because the address is stable from the setup phase, and a write takes the
  // port in its access cycle, when no read is due
  assign ram_addr = {word_of(entry), bank_sel};
  assign ram_req  = table_we | (capture_i & !(access_i & write_i));

  gct_ram_1rw #(
      .Width(ConstDataW),
      .Depth(RamDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (table_we),
      .addr_i (ram_addr),
      .wdata_i(wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
    end else if (table_we) begin
      loaded_q[ram_addr] <= 1'b1;
    end
  end

  // read data are data path registers and are left out of reset, so that an access
  // waiting in reset still returns the table contents, and a hole reads as zero
  always_ff @(posedge clk_i) begin
    if (ram_req && !table_we) begin
      read_loaded_q  <= loaded_q[ram_addr] && (entry.table_id != TBL_NONE);
      read_default_q <= read_entry(Defaults, entry);
    end
  end

  assign rdata_o = ApbDataW'(read_loaded_q ? ram_rdata : read_default_q);

  // write bus to the table copies of the units
  const_wr_t table_wr;
  const_wr_t const_wr_q;

  assign table_wr = '{
      en: table_we,
      bank: bank_sel,
      table_id: entry.table_id,
      outer: entry.outer,
      inner: entry.inner,
      data: wdata
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      const_wr_q <= '0;
    end else begin
      const_wr_q <= table_wr;
    end
  end

  assign const_wr_o = const_wr_q;

  // the check tables of both banks, also held here in flops
  // They take the write in the cycle of the access, one cycle ahead of the bus.
  gct_table_copy #(
      .Table  (TBL_FIT_QUOTA),
      .Rows   (NumRegions),
      .Cols   (NumSeedTypesMax),
      .Width  (FitQuotaW),
      .RowBits(RegionW),
      .ColBits(TypeIdxW),
      .Default(Defaults.fit_quota)
  ) u_fit_quota (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(table_wr),
      .bank_i    (!active_q),
      .banks_o   (),
      .table_o   (shadow_fit_quota)
  );

  gct_table_copy #(
      .Table  (TBL_WEIGHT),
      .Rows   (NumSeedTypesMax),
      .Width  (WeightW),
      .RowBits(TypeIdxW),
      .ColBits(0),
      .Default(Defaults.weight)
  ) u_weight (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(table_wr),
      .bank_i    (!active_q),
      .banks_o   (),
      .table_o   (shadow_weight)
  );

  gct_table_copy #(
      .Table  (TBL_REGION_CAP),
      .Rows   (NumRegions),
      .Width  (RegionCapW),
      .RowBits(RegionW),
      .ColBits(0),
      .Default(Defaults.region_cap)
  ) u_region_cap (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(table_wr),
      .bank_i    (!active_q),
      .banks_o   (),
      .table_o   (shadow_region_cap)
  );

  // constants check on the shadow bank, sums in the cycle of the request and the verdict two
  // cycles later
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
      weight_q[s] <= shadow_weight[s];
    end
    weight_sum_q  <= weight_sum;
    weight_zero_q <= weight_zero;

    for (int p = 0; p < NumCapPairs; p++) begin
      cap_pair_q[p] <= SumW'(shadow_region_cap[2*p]) + SumW'(shadow_region_cap[2*p+1]);
    end
  end

  // codes 1 to 3
  always_ff @(posedge clk_i) begin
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
    fit_over_q <= fit_over;
    weight_over_q <= weight_zero_q
                     || (RoundW'(NumRegions) * RoundW'(weight_sum_q) > RoundW'(MatchPasses));
    cap_over_q <= cap_sum > RoundW'(MaxTracks);
  end

  // Code 4 on the G grants of one region. Whole rounds k = floor(G / W) are found by comparing W
  // with G / j. Every weight is at least 1 once code 2 passes, so k is at most MaxRounds, and a
  // zero weight is refused by code 2 whatever is found here.
  if (ShareCheck) begin : g_share
    logic [NumTypes-1:0][WeightW-1:0] share_weight_q;
    logic [NumTypes-1:0][ ShareW-1:0] share_full_q;
    logic [   RestW-1:0]              share_rest_q;

    always_ff @(posedge clk_i) begin
      logic [RestW-1:0] rest;
      logic [NumTypes-1:0][ShareW-1:0] full;

      rest = RestW'(RegionGrants);
      full = '0;
      for (int j = 1; j <= MaxRounds; j++) begin
        if (weight_sum_q <= SumW'(RegionGrants / j)) begin
          rest = RestW'(SumW'(RegionGrants) - SumW'(j) * weight_sum_q);
          for (int s = 0; s < NumTypes; s++) begin
            full[s] = ShareW'(j) * ShareW'(weight_q[s]);
          end
        end
      end
      share_full_q   <= full;
      share_weight_q <= weight_q;
      share_rest_q   <= rest;
    end

    always_comb begin
      share_over = 1'b0;
      for (int s = 0; s < NumTypes; s++) begin
        logic [ShareW-1:0] part;
        // the rest is cut to ShareW bits only where it is below the weight
        part = (RestW'(share_weight_q[s]) < share_rest_q) ? ShareW'(share_weight_q[s])
                                                          : ShareW'(share_rest_q);
        share_over = share_over | (share_full_q[s] + part > ShareW'(PassesPerReq));
      end
    end
  end else begin : g_no_share
    assign share_over = 1'b0;
  end

  // lowest failing code
  always_comb begin
    if (fit_over_q) begin
      check = CodeFitQuota;
    end else if (weight_over_q) begin
      check = CodeWeight;
    end else if (cap_over_q) begin
      check = CodeRegionCap;
    end else if (share_over) begin
      check = CodeShare;
    end else begin
      check = '0;
    end
  end

  // swap request, check verdict and exchange
  assign swap_accept = swap_req_i & !pending_q;
  assign check_due = pending_q & (age_q == CheckAge);
  assign refuse = check_due & (check != '0);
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
        code_q <= check;
      end else if (apply) begin
        code_q <= '0;
      end
    end
  end

  assign active_o = active_q;
  assign event_bank_o = active_now;
  assign pending_o = pending_q;
  assign shadow_writable_o = !in_use[!active_q];
  assign check_code_o = code_q;
  assign swap_done_o = apply;
  assign swap_refused_o = refuse;

  `GCT_ASSERT(active_bank_in_use, in_use[active_q])
  `GCT_ASSERT(bus_writes_shadow_only, const_wr_q.en |-> const_wr_q.bank != active_q)
  `GCT_ASSERT(no_write_in_use, table_we |-> !in_use[bank_sel])
  `GCT_ASSERT(refuse_or_apply, !(refuse && apply))
  `GCT_ASSERT(apply_after_check, apply |-> pending_q && age_q == SwapAge)
  `GCT_ASSERT(shadow_stable_while_pending, pending_q && !apply |=> $stable(shadow_fit_quota)
                                           && $stable(shadow_weight) && $stable(shadow_region_cap))

endmodule
