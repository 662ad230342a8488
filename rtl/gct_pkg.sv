package gct_pkg;

  // builds
  typedef enum logic {
    BUILD_PROMPT    = 1'b0,
    BUILD_DISPLACED = 1'b1
  } build_e;

  // block sizes
  localparam int unsigned NumLinks = 24;
  localparam int unsigned NumRegions = 8;
  localparam int unsigned NumLayers = 6;
  localparam int unsigned MemsPerRegion = 8;
  localparam int unsigned NumMems = NumRegions * MemsPerRegion;
  localparam int unsigned NumSeedTypesMax = 11;
  localparam int unsigned NumSeedTypes = 8;
  localparam int unsigned NumMatchEngines = 16;
  localparam int unsigned NumLanes = NumRegions;

  // schedule
  localparam int unsigned SlotCycles = 72;
  localparam int unsigned LatencyCycles = 1024;
  localparam int unsigned VoteLatency = 3;
  localparam int unsigned LinkDelay = VoteLatency + 1;

  // window starts, in cycles after the first stub cycle of the event
  localparam int unsigned WinUnpack = LinkDelay;
  localparam int unsigned WinRoute = 88;
  localparam int unsigned WinSeed = 176;
  localparam int unsigned WinMatch = 264;
  localparam int unsigned WinAdmit = 360;
  localparam int unsigned WinFit = 448;
  localparam int unsigned WinDup = 632;
  localparam int unsigned WinFormat = 720;
  localparam int unsigned WinRelease = 800;
  localparam int unsigned WinEmit = 1016;
  localparam int unsigned EmitLead = LatencyCycles - WinEmit;

  typedef enum logic [3:0] {
    STEP_UNPACK  = 4'd0,
    STEP_ROUTE   = 4'd1,
    STEP_SEED    = 4'd2,
    STEP_MATCH   = 4'd3,
    STEP_ADMIT   = 4'd4,
    STEP_FIT     = 4'd5,
    STEP_DUP     = 4'd6,
    STEP_FORMAT  = 4'd7,
    STEP_RELEASE = 4'd8,
    STEP_EMIT    = 4'd9
  } step_e;
  localparam int unsigned NumSteps = 10;

  // capacities
  localparam int unsigned MaxStubsPerLink = SlotCycles;
  localparam int unsigned PortLimit = 4;
  localparam int unsigned BandLimit = 4;
  localparam int unsigned MemBanks = 4;
  localparam int unsigned MemRows = 8;
  localparam int unsigned MemDepth = MemBanks * MemRows;
  localparam int unsigned MemPages = 4;
  localparam int unsigned LinkPages = 2;
  localparam int unsigned SeedsPerEngine = 16;
  localparam int unsigned LateLimit = 4;
  localparam int unsigned SeedPages = 2;
  localparam int unsigned PairLastIssue = 47;
  localparam int unsigned SeedsPerPass = 4;
  localparam int unsigned PassCycles = 8;
  localparam int unsigned GrantsPerCycle = 2;
  localparam int unsigned MatchPasses = 112;
  localparam int unsigned MatchStreamCycles = 72;
  localparam int unsigned CandPages = 2;
  localparam int unsigned ThreadsPerLane = 12;
  localparam int unsigned RingDepth = 24;
  localparam int unsigned FitPasses = 6;
  localparam int unsigned FitPages = 4;
  localparam int unsigned MaxFitThreads = NumLanes * ThreadsPerLane;
  localparam int unsigned MaxTracks = 64;
  localparam int unsigned OutPages = 8;
  localparam int unsigned OutWords = MaxTracks + 1;
  localparam int unsigned ReadoutFifoWords = 64;
  localparam int unsigned ReadoutRecordWords = 4;

  // fixed latencies at unit boundaries
  localparam int unsigned ReplayLatency = 2;
  localparam int unsigned MemReadLatency = 2;
  localparam int unsigned ReadLatency = 2;

  // field widths
  localparam int unsigned TagW = 12;
  localparam int unsigned EvtW = 8;
  localparam int unsigned LinkW = 5;
  localparam int unsigned CycleW = 7;
  localparam int unsigned OriginW = LinkW + CycleW;
  localparam int unsigned ModuleW = 8;
  localparam int unsigned LayerW = 3;
  localparam int unsigned RadiusW = 12;
  localparam int unsigned PhiW = 17;
  localparam int unsigned PhiLocalW = 14;
  localparam int unsigned PhiStoredW = 16;
  localparam int unsigned ZW = 15;
  localparam int unsigned BendW = 5;
  localparam int unsigned RegionW = 3;
  localparam int unsigned MemW = 6;
  localparam int unsigned AddrW = 5;
  localparam int unsigned RowW = 3;
  localparam int unsigned CountW = 6;
  localparam int unsigned AdmitCountW = $clog2(NumSeedTypesMax * SeedsPerEngine + 1);
  localparam int unsigned TypeW = 4;
  localparam int unsigned SeedIdxW = 4;
  localparam int unsigned CidW = RegionW + TypeW + SeedIdxW;
  localparam int unsigned ParW = 18;
  localparam int unsigned CovW = 24;
  localparam int unsigned Chi2W = 16;
  localparam int unsigned Chi2LayerW = 12;
  localparam int unsigned Chi2Frac = 4;
  localparam int unsigned QualW = 3;
  localparam int unsigned ThreadW = 4;
  localparam int unsigned CntW = 16;
  localparam int unsigned TruncW = 11;
  localparam int unsigned CrcW = 32;
  localparam int unsigned TrackW = 128;
  localparam int unsigned ReadoutW = 64;
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;

  // constant table widths
  localparam int unsigned GapEntries = 32;
  localparam int unsigned GapBaseW = 13;
  localparam int unsigned RecipW = 18;
  localparam int unsigned FitRecipEntries = 256;
  localparam int unsigned WindowW = 16;
  localparam int unsigned CutW = 17;
  localparam int unsigned WeightW = 4;
  localparam int unsigned MatchQuotaW = 5;
  localparam int unsigned FitQuotaW = 4;
  localparam int unsigned RegionCapW = 7;

  // link side
  typedef enum logic {
    FRAME_HEADER  = 1'b0,
    FRAME_TRAILER = 1'b1
  } frame_kind_e;

  typedef struct packed {
    logic [ModuleW-1:0]      module_id;
    logic [LayerW-1:0]       layer;
    logic [RadiusW-1:0]      r;
    logic [PhiW-1:0]         phi;
    logic signed [ZW-1:0]    z;
    logic signed [BendW-1:0] bend;
    logic [3:0]              spare;
  } stub_word_t;

  typedef struct packed {
    logic [LinkW-1:0]  link;
    logic [CycleW-1:0] cycle;
  } origin_t;

  // stored stub, one memory entry
  typedef struct packed {
    logic signed [PhiStoredW-1:0] phi;
    logic signed [ZW-1:0]         z;
    logic [RadiusW-1:0]           r;
    logic signed [BendW-1:0]      bend;
    origin_t                      origin;
    logic                         primary;
  } stub_t;
  localparam int unsigned StubW = $bits(stub_t);

  // event descriptor
  typedef struct packed {
    logic                valid;
    logic [EvtW-1:0]     number;
    logic [TagW-1:0]     tag;
    logic                bank;
    logic                spy;
    logic [NumLinks-1:0] link_err;
  } desc_t;

  typedef struct packed {
    logic  start;
    desc_t desc;
  } win_t;

  typedef struct packed {
    logic found;
    logic [TagW-1:0] tag;
  } vote_t;

  typedef struct packed {
    logic hdr;
    logic crc;
    logic frame;
  } link_err_t;

  // memory write and stream
  typedef struct packed {
    logic              en;
    logic [RowW-1:0]   row;
    stub_t             data;
  } mem_wr_t;

  typedef struct packed {
    logic              valid;
    logic [RowW-1:0]   row;
    logic [CountW-1:0] count;
    stub_t [MemBanks-1:0] entry;
  } mem_stream_t;

  // seeds and candidates
  typedef struct packed {
    logic [RegionW-1:0]  region;
    logic [TypeW-1:0]    stype;
    logic [SeedIdxW-1:0] index;
  } cid_t;

  typedef struct packed {
    logic signed [ParW-1:0] rinv;
    logic signed [ParW-1:0] phi0;
    logic signed [ParW-1:0] tanl;
    logic signed [ParW-1:0] z0;
  } helix_t;

  typedef struct packed {
    helix_t           par;
    logic [AddrW-1:0] inner_addr;
    logic [AddrW-1:0] outer_addr;
  } seed_t;

  typedef struct packed {
    logic                 valid;
    cid_t                 cid;
    helix_t               par;
    logic [NumLayers-1:0] hit;
    stub_t [NumLayers-1:0] stub;
  } cand_t;

  typedef struct packed {
    logic                             valid;
    cid_t                             cid;
    helix_t                           par;
    logic [Chi2W-1:0]                 chi2;
    logic [NumLayers-1:0][Chi2LayerW-1:0] chi2_layer;
    logic [NumLayers-1:0]             hit;
    origin_t [NumLayers-1:0]          origin;
  } fitted_t;

  // read and write ports between units
  localparam int unsigned CandRowW = 6;
  localparam int unsigned GrantW = 7;
  localparam int unsigned GrantCntW = 32;

  typedef struct packed {
    logic                valid;
    logic                page;
    logic [RegionW-1:0]  region;
    logic [TypeW-1:0]    tidx;
    logic [SeedIdxW-1:0] index;
  } seed_rd_t;

  // one candidate buffer row holds the four positions of one pass, row = type * 4 + pass
  typedef struct packed {
    logic                valid;
    logic                page;
    logic [CandRowW-1:0] row;
  } cand_rd_t;

  typedef cand_t [SeedsPerPass-1:0] cand_row_t;

  typedef struct packed {
    logic               en;
    logic [1:0]         page;
    logic [ThreadW-1:0] slot;
    cand_t              cand;
  } fit_wr_t;

  typedef struct packed {
    logic               valid;
    logic [1:0]         page;
    logic [ThreadW-1:0] slot;
  } fit_rd_t;

  // track stream words
  typedef struct packed {
    logic signed [ParW-1:0] rinv;
    logic signed [ParW-1:0] phi0;
    logic signed [ParW-1:0] tanl;
    logic signed [ParW-1:0] z0;
    logic [Chi2W-1:0]       chi2;
    logic [NumLayers-1:0]   hit;
    logic [QualW-1:0]       quality;
    cid_t                   cid;
    logic signed [ParW-1:0] d0;
    logic [1:0]             spare;
  } track_word_t;

  typedef struct packed {
    logic                        router_port;
    logic                        router_budget;
    logic                        seeding;
    logic                        match;
    logic                        fit;
    logic                        output_cap;
  } trunc_flags_t;

  typedef struct packed {
    logic [TagW-1:0]     tag;
    logic [EvtW-1:0]     number;
    logic [6:0]          count;
    logic [NumLinks-1:0] link_err;
    trunc_flags_t        flags;
    logic [70:0]         spare;
  } header_word_t;

  // readout record
  localparam logic [3:0] ReadoutKindEvent = 4'h1;

  typedef struct packed {
    logic [3:0]          kind;
    logic [TagW-1:0]     tag;
    logic [EvtW-1:0]     number;
    logic [NumLinks-1:0] link_err;
    logic [7:0]          count;
    logic [1:0]          spare;
    trunc_flags_t        flags;
  } readout_head_t;

  typedef struct packed {
    logic [CntW-1:0] router_port;
    logic [CntW-1:0] router_budget;
    logic [CntW-1:0] pair;
    logic [CntW-1:0] seed_buffer;
    logic [CntW-1:0] match;
    logic [CntW-1:0] guest;
    logic [CntW-1:0] merge;
    logic [CntW-1:0] fit;
    logic [CntW-1:0] dup_removed;
    logic [CntW-1:0] region_cap;
    logic [CntW-1:0] overflow;
    logic [CntW-2:0] unrouted;
    logic            page_drop;
  } readout_counts_t;

  // internal register bus, from the apb slave to the monitor
  typedef struct packed {
    logic                 valid;
    logic                 write;
    logic [ApbAddrW-1:0]  addr;
    logic [ApbDataW-1:0]  wdata;
  } reg_req_t;

  typedef struct packed {
    logic                ready;
    logic [ApbDataW-1:0] rdata;
    logic                err;
  } reg_rsp_t;

  // one bank of constants
  typedef struct packed {
    logic [NumLayers-1:0][RadiusW-1:0]                         radius;
    logic [PhiLocalW-2:0]                                      edge_band;
    logic [ZW-2:0]                                             z_band;
    logic [2:0]                                                min_layers;
    logic [Chi2W-1:0]                                          q_chi2_tight;
    logic [Chi2W-1:0]                                          q_chi2_loose;
    logic [2:0]                                                q_hits;
    logic [NumSeedTypesMax-1:0][WeightW-1:0]                   weight;
    logic [NumSeedTypesMax-1:0][WindowW-1:0]                   pair_dphi;
    logic [NumSeedTypesMax-1:0][WindowW-1:0]                   pair_dz;
    logic [NumSeedTypesMax-1:0][GapBaseW-1:0]                  gap_base;
    logic [NumSeedTypesMax-1:0][CutW-1:0]                      rinv_max;
    logic [NumSeedTypesMax-1:0][CutW-1:0]                      z0_max;
    logic [NumSeedTypesMax-1:0][GapEntries-1:0][RecipW-1:0]    gap_recip;
    logic [NumSeedTypesMax-1:0][NumLayers-1:0][WindowW-1:0]    win_phi;
    logic [NumSeedTypesMax-1:0][NumLayers-1:0][WindowW-1:0]    win_z;
    logic [NumRegions-1:0][NumSeedTypesMax-1:0][MatchQuotaW-1:0] match_quota;
    logic [NumRegions-1:0][NumSeedTypesMax-1:0][FitQuotaW-1:0] fit_quota;
    logic [NumLayers-1:0][CovW-1:0]                            var_phi;
    logic [NumLayers-1:0][CovW-1:0]                            var_z;
    logic [NumSeedTypesMax-1:0][3:0][CovW-1:0]                 cov_init;
    logic [NumRegions-1:0][RegionCapW-1:0]                     region_cap;
    logic [FitRecipEntries-1:0][RecipW-1:0]                    fit_recip;
  } const_bank_t;

  // constant tables, as addressed on the table write bus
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
    TBL_FIT_RECIP,
    TBL_TRIP_GAIN,
    TBL_D0_PROJ
  } table_e;

  localparam int unsigned ConstOuterW = $clog2(FitRecipEntries);
  localparam int unsigned ConstInnerW = $clog2(GapEntries);
  localparam int unsigned ConstDataW = CovW;

  // seeding cut columns and covariance columns of a row
  localparam int unsigned NumCuts = 5;
  localparam int unsigned NumCovInit = 4;

  // one accepted table write, broadcast from the control unit to every table copy
  typedef struct packed {
    logic                   en;
    logic                   bank;
    table_e                 table_id;
    logic [ConstOuterW-1:0] outer;
    logic [ConstInnerW-1:0] inner;
    logic [ConstDataW-1:0]  data;
  } const_wr_t;

  // seeding cuts of one seed type and bank
  typedef struct packed {
    logic [WindowW-1:0]  pair_dphi;
    logic [WindowW-1:0]  pair_dz;
    logic [GapBaseW-1:0] gap_base;
    logic [CutW-1:0]     rinv_max;
    logic [CutW-1:0]     z0_max;
  } seed_cuts_t;

  // seed type layer table, layers 0..5 are L1..L6
  typedef struct packed {
    logic [LayerW-1:0]    inner;
    logic [LayerW-1:0]    outer;
    logic [LayerW-1:0]    third;
    logic                 triplet;
    logic [1:0]           half;
    logic [NumLayers-1:0] proj;
  } seed_layers_t;

  localparam logic [1:0] HalfNone = 2'd0;
  localparam logic [1:0] HalfMinus = 2'd1;
  localparam logic [1:0] HalfPlus = 2'd2;

  // Listed from type 10 down without index keys, because the slang 11 linter places the index
  // keys of a packed array pattern by position and would reverse the table.
  localparam seed_layers_t [NumSeedTypesMax-1:0] SeedLayers = '{
    '{inner: 3'd2, outer: 3'd4, third: 3'd5, triplet: 1'b1, half: HalfNone, proj: 6'b001011},
    '{inner: 3'd3, outer: 3'd4, third: 3'd5, triplet: 1'b1, half: HalfNone, proj: 6'b000111},
    '{inner: 3'd2, outer: 3'd3, third: 3'd4, triplet: 1'b1, half: HalfNone, proj: 6'b100011},
    '{inner: 3'd3, outer: 3'd5, third: 3'd0, triplet: 1'b0, half: HalfNone, proj: 6'b010111},
    '{inner: 3'd4, outer: 3'd5, third: 3'd0, triplet: 1'b0, half: HalfNone, proj: 6'b001111},
    '{inner: 3'd3, outer: 3'd4, third: 3'd0, triplet: 1'b0, half: HalfNone, proj: 6'b100111},
    '{inner: 3'd2, outer: 3'd3, third: 3'd0, triplet: 1'b0, half: HalfNone, proj: 6'b110011},
    '{inner: 3'd1, outer: 3'd2, third: 3'd0, triplet: 1'b0, half: HalfPlus, proj: 6'b111001},
    '{inner: 3'd1, outer: 3'd2, third: 3'd0, triplet: 1'b0, half: HalfMinus, proj: 6'b111001},
    '{inner: 3'd0, outer: 3'd1, third: 3'd0, triplet: 1'b0, half: HalfPlus, proj: 6'b111100},
    '{inner: 3'd0, outer: 3'd1, third: 3'd0, triplet: 1'b0, half: HalfMinus, proj: 6'b111100}
  };

  // memory index within a region
  localparam int unsigned MemL1Minus = 0;
  localparam int unsigned MemL1Plus = 1;
  localparam int unsigned MemL2Minus = 2;
  localparam int unsigned MemL2Plus = 3;

  function automatic logic [2:0] mem_of_layer(input logic [LayerW-1:0] layer, input logic plus);
    if (layer < 3'd2) begin
      return {1'b0, layer[0], plus};
    end
    return 3'(layer + 3'd2);
  endfunction

  // saturating helpers
  function automatic logic [CntW-1:0] sat_inc(input logic [CntW-1:0] value,
                                              input logic [CntW-1:0] step);
    logic [CntW:0] sum;
    sum = {1'b0, value} + {1'b0, step};
    return sum[CntW] ? '1 : sum[CntW-1:0];
  endfunction

  // displaced build
  typedef enum logic [TypeW-1:0] {
    SEED_L1L2_MINUS = 4'd0,
    SEED_L1L2_PLUS  = 4'd1,
    SEED_L2L3_MINUS = 4'd2,
    SEED_L2L3_PLUS  = 4'd3,
    SEED_L3L4       = 4'd4,
    SEED_L4L5       = 4'd5,
    SEED_L5L6       = 4'd6,
    SEED_L4L6       = 4'd7,
    SEED_L3L4L5     = 4'd8,
    SEED_L4L5L6     = 4'd9,
    SEED_L3L5L6     = 4'd10
  } seed_type_e;

  localparam int unsigned NumSeedTypesDisplaced = NumSeedTypesMax;
  localparam int unsigned FirstTripletType = 8;
  localparam int unsigned NumTripletTypes = NumSeedTypesDisplaced - FirstTripletType;
  localparam int unsigned NumSeedEnginesDisplaced = NumRegions * NumSeedTypesDisplaced;
  localparam int unsigned CandPositionsDisplaced = NumSeedTypesDisplaced * SeedsPerEngine;
  localparam int unsigned CandRowsDisplaced = CandPositionsDisplaced / SeedsPerPass;
  localparam logic [ApbDataW-1:0] BuildRegDisplaced = 32'h0030_0B01;

  // d0 is signed, LSB 2^-7 mm
  localparam int unsigned D0W = ParW;
  localparam int unsigned D0Frac = 7;
  localparam int unsigned NumParDisplaced = 5;
  localparam int unsigned NumCovDisplaced = NumParDisplaced * (NumParDisplaced + 1) / 2;
  localparam int unsigned NumCovInitDisplaced = NumParDisplaced;
  localparam int unsigned TripGainW = 16;
  localparam int unsigned D0ProjW = RecipW;
  localparam int unsigned D0SlopeCoef = 83443;
  localparam int unsigned CurvD0Coef = 20213;
  localparam int unsigned NumTripCuts = 3;
  localparam int unsigned NumTripGains = 3;

  typedef struct packed {
    logic signed [ParW-1:0] rinv;
    logic signed [ParW-1:0] phi0;
    logic signed [ParW-1:0] tanl;
    logic signed [ParW-1:0] z0;
    logic signed [D0W-1:0]  d0;
  } helix5_t;

  typedef struct packed {
    helix5_t          par;
    logic [AddrW-1:0] inner_addr;
    logic [AddrW-1:0] outer_addr;
    logic [AddrW-1:0] third_addr;
  } seed3_t;

  // seeding cut columns 5 to 7 of a triplet type
  typedef struct packed {
    logic [WindowW-1:0] trip_dphi;
    logic [WindowW-1:0] trip_dz;
    logic [CutW-1:0]    d0_max;
  } trip_cuts_t;

  typedef struct packed {
    logic [TripGainW-1:0] d0_gain;
    logic [TripGainW-1:0] rinv_corr;
    logic [TripGainW-1:0] phi0_corr;
  } trip_gain_t;

  // triplet tables of one bank, and the z0 cut of the triplet rows, one row a seed type
  typedef struct packed {
    logic [NumSeedTypesMax-1:0][WindowW-1:0]   trip_dphi;
    logic [NumSeedTypesMax-1:0][WindowW-1:0]   trip_dz;
    logic [NumSeedTypesMax-1:0][CutW-1:0]      d0_max;
    logic [NumSeedTypesMax-1:0][TripGainW-1:0] d0_gain;
    logic [NumSeedTypesMax-1:0][TripGainW-1:0] rinv_corr;
    logic [NumSeedTypesMax-1:0][TripGainW-1:0] phi0_corr;
    logic [NumSeedTypesMax-1:0][CutW-1:0]      z0_max;
  } trip_bank_t;

  // third-layer stub of a pair, as it passes the selection tree
  // late marks an upper-band copy taken by a pair of two primary copies
  typedef struct packed {
    logic                         hit;
    logic                         late;
    logic [WindowW-1:0]           offset;
    logic [AddrW-1:0]             addr;
    logic signed [PhiStoredW-1:0] phi;
    logic [RadiusW-1:0]           r;
  } third_pick_t;

  // memory of a seed layer in a region
  function automatic int unsigned seed_memory(input int unsigned region,
                                              input logic [LayerW-1:0] layer,
                                              input logic [1:0] half);
    return region * MemsPerRegion + 32'(mem_of_layer(layer, half == HalfPlus));
  endfunction

  // secondary copy of a stub of the region above
  // verilator lint_off UNUSEDSIGNAL
  // only the primary flag and phi are read
  function automatic logic upper_band(input stub_t stub);
    return !stub.primary && stub.phi >= $signed(PhiStoredW'(1 << PhiLocalW));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // a pair seed in the record of the displaced build
  function automatic seed3_t seed3_of(input seed_t seed);
    seed3_t wide;
    wide.par.rinv   = seed.par.rinv;
    wide.par.phi0   = seed.par.phi0;
    wide.par.tanl   = seed.par.tanl;
    wide.par.z0     = seed.par.z0;
    wide.par.d0     = '0;
    wide.inner_addr = seed.inner_addr;
    wide.outer_addr = seed.outer_addr;
    wide.third_addr = '0;
    return wide;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // d0 and the third address are dropped
  function automatic seed_t seed_of(input seed3_t wide);
    seed_t seed;
    seed.par.rinv   = wide.par.rinv;
    seed.par.phi0   = wide.par.phi0;
    seed.par.tanl   = wide.par.tanl;
    seed.par.z0     = wide.par.z0;
    seed.inner_addr = wide.inner_addr;
    seed.outer_addr = wide.outer_addr;
    return seed;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // spy capture
  localparam logic [ApbAddrW-1:0] RegSpyCtrl = 16'h0030;
  localparam logic [ApbAddrW-1:0] RegSpyTag = 16'h0034;
  localparam logic [ApbAddrW-1:0] RegSpyEvery = 16'h0038;
  localparam logic [ApbAddrW-1:0] RegSpyStatus = 16'h003C;
  localparam logic [ApbAddrW-1:0] AddrSpySent = 16'h0E94;
  localparam logic [ApbAddrW-1:0] AddrSpyBusyDrop = 16'h0E98;
  localparam logic [ApbAddrW-1:0] AddrSpySizeDrop = 16'h0E9C;
  localparam int unsigned IrqSpyDrop = 4;

  localparam logic [3:0] ReadoutKindSpy = 4'h2;
  localparam int unsigned SpyBufferWords = 2048;
  localparam int unsigned SpySegmentWords = 64;
  localparam int unsigned SpyEveryW = 16;
  localparam int unsigned SpyRawCountW = 12;
  localparam int unsigned SpyRawMax = 1914;

  typedef struct packed {
    logic truncation;
    logic link_error;
    logic every;
    logic tag;
  } spy_cause_t;

  typedef struct packed {
    logic [ApbDataW-5:0] spare;
    spy_cause_t          select;
  } spy_ctrl_t;

  typedef struct packed {
    logic [3:0]              kind;
    logic [TagW-1:0]         tag;
    logic [EvtW-1:0]         number;
    logic [5:0]              segment;
    logic                    last;
    logic                    raw;
    spy_cause_t              cause;
    logic [6:0]              count;
    logic [SpyRawCountW-1:0] raw_words;
    logic                    tracks;
    logic [7:0]              spare;
  } spy_head_t;

  typedef struct packed {
    logic [CycleW-1:0]   cycle;
    logic [8:0]          spare;
    logic [NumLinks-1:0] frame_valid;
    logic [NumLinks-1:0] stub_valid;
  } spy_map_t;

  typedef struct packed {
    logic [30:0]      spare;
    frame_kind_e      kind;
    logic [CrcW-1:0]  data;
  } spy_frame_t;

  // five-parameter fit records of the displaced build
  typedef struct packed {
    logic                  valid;
    cid_t                  cid;
    helix5_t               par;
    logic [NumLayers-1:0]  hit;
    stub_t [NumLayers-1:0] stub;
  } cand5_t;

  typedef cand5_t [SeedsPerPass-1:0] cand5_row_t;

  typedef struct packed {
    logic               en;
    logic [1:0]         page;
    logic [ThreadW-1:0] slot;
    cand5_t             cand;
  } fit5_wr_t;

  // candidates between the two records, d0 taken as 0 or dropped
  function automatic cand5_t cand5_of(input cand_t cand);
    cand5_t wide;
    wide.valid    = cand.valid;
    wide.cid      = cand.cid;
    wide.par.rinv = cand.par.rinv;
    wide.par.phi0 = cand.par.phi0;
    wide.par.tanl = cand.par.tanl;
    wide.par.z0   = cand.par.z0;
    wide.par.d0   = '0;
    wide.hit      = cand.hit;
    wide.stub     = cand.stub;
    return wide;
  endfunction

  function automatic cand_t cand_of(input cand5_t wide);
    cand_t cand;
    cand.valid    = wide.valid;
    cand.cid      = wide.cid;
    cand.par.rinv = wide.par.rinv;
    cand.par.phi0 = wide.par.phi0;
    cand.par.tanl = wide.par.tanl;
    cand.par.z0   = wide.par.z0;
    cand.hit      = wide.hit;
    cand.stub     = wide.stub;
    return cand;
  endfunction

  typedef struct packed {
    logic                                 valid;
    cid_t                                 cid;
    helix5_t                              par;
    logic [Chi2W-1:0]                     chi2;
    logic [NumLayers-1:0][Chi2LayerW-1:0] chi2_layer;
    logic [NumLayers-1:0]                 hit;
    origin_t [NumLayers-1:0]              origin;
  } fitted5_t;

  // fitted tracks without d0
  function automatic fitted_t fitted_of(input fitted5_t wide);
    fitted_t track;
    track.valid      = wide.valid;
    track.cid        = wide.cid;
    track.par.rinv   = wide.par.rinv;
    track.par.phi0   = wide.par.phi0;
    track.par.tanl   = wide.par.tanl;
    track.par.z0     = wide.par.z0;
    track.chi2       = wide.chi2;
    track.chi2_layer = wide.chi2_layer;
    track.hit        = wide.hit;
    track.origin     = wide.origin;
    return track;
  endfunction

endpackage
