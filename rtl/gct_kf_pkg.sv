package gct_kf_pkg;

  import gct_pkg::*;

  // state and covariance
  localparam int unsigned NumPar = 4;
  localparam int unsigned NumCov = 10;
  localparam int unsigned ParRinv = 0;
  localparam int unsigned ParPhi0 = 1;
  localparam int unsigned ParTanl = 2;
  localparam int unsigned ParZ0 = 3;
  localparam int unsigned CovMax = (1 << (CovW - 1)) - 1;

  // arithmetic widths
  localparam int unsigned RW = RadiusW + 1;
  localparam int unsigned ResW = ParW;
  localparam int unsigned PhiShift = 12;
  localparam int unsigned ZShift = 9;
  localparam int unsigned DetW = 2 * CovW;
  localparam int unsigned HalfW = CovW / 2;
  localparam int unsigned LenW = 6;
  localparam int unsigned MantW = 18;
  localparam int unsigned MantFrac = MantW - 1;
  localparam int unsigned IdxLsb = MantFrac - 8;
  localparam int unsigned ExpW = 8;
  localparam int unsigned GainW = 18;
  localparam int unsigned GainTermW = 20;
  localparam int unsigned GainFrac = 13;
  localparam int unsigned GainOffset = 14;
  localparam int unsigned WvecW = 24;
  localparam int unsigned WvecTermW = 26;
  localparam int unsigned WvecOffset = 21;
  localparam int unsigned Chi2Shift = 14;
  localparam int unsigned Chi2LayerMax = (1 << Chi2LayerW) - 1;
  localparam int unsigned Chi2Max = (1 << Chi2W) - 1;

  // arcsine series
  localparam int unsigned SqShift = 18;
  localparam int unsigned SeriesShift = 16;
  localparam int unsigned RatioShift = 18;
  localparam int unsigned AsinCoef2 = 107802;
  localparam int unsigned AsinCoef4 = 119696;
  localparam int unsigned AsinCoef6 = 175797;

  // the three entries of adj(S), in the order S22, -S12, S11
  localparam int unsigned NumAdj = 3;
  localparam int unsigned Adj11 = 0;
  localparam int unsigned Adj12 = 1;
  localparam int unsigned Adj22 = 2;

  // stages of the update pipeline, the entry stage included
  localparam int unsigned EntryStages = 1;
  localparam int unsigned PredictStages = 4;
  localparam int unsigned RecipStages = 9;
  localparam int unsigned GainStages = 6;
  localparam int unsigned CommitStages = 4;
  localparam int unsigned UpdateStages = EntryStages + PredictStages + RecipStages + GainStages
                                         + CommitStages;

  // the residual is formed beside P H^T, S and the reciprocal
  localparam int unsigned ResidualStages = 8;

  // buffers, addressed by {page, slot}
  localparam int unsigned BufAddrW = 2 + ThreadW;
  localparam int unsigned BufDepth = 1 << BufAddrW;
  localparam int unsigned RingPosW = $clog2(RingDepth);
  localparam int unsigned PassW = $clog2(FitPasses);

  localparam int unsigned WideW = 80;
  typedef logic signed [WideW-1:0] wide_t;

  typedef logic [NumPar-1:0][ParW-1:0] kf_par_t;
  typedef logic [NumCov-1:0][CovW-1:0] kf_cov_t;
  typedef logic [NumPar-1:0][CovW-1:0] kf_col_t;
  typedef logic [NumLayers-1:0][Chi2LayerW-1:0] kf_chi2_t;

  typedef struct packed {
    kf_par_t  x;
    kf_cov_t  cov;
    kf_chi2_t chi2_layer;
  } kf_ctx_t;

  typedef struct packed {
    logic               valid;
    logic               live;
    logic [PassW-1:0]   pass;
    logic [1:0]         page;
    logic [ThreadW-1:0] slot;
    logic               bank;
  } kf_ctl_t;

  // the part of a candidate read on every pass
  typedef struct packed {
    logic signed [PhiStoredW-1:0] phi;
    logic signed [ZW-1:0]         z;
    logic [RadiusW-1:0]           r;
  } kf_meas_t;

  typedef struct packed {
    logic                     valid;
    logic [TypeW-1:0]         stype;
    helix_t                   par;
    logic [NumLayers-1:0]     hit;
    kf_meas_t [NumLayers-1:0] meas;
  } kf_cand_t;

  // the part of a candidate needed when its fitted track is written
  typedef struct packed {
    logic                    valid;
    cid_t                    cid;
    logic [NumLayers-1:0]    hit;
    origin_t [NumLayers-1:0] origin;
  } kf_meta_t;

  // five-parameter fit of the displaced build
  localparam int unsigned NumPar5 = NumParDisplaced;
  localparam int unsigned NumCov5 = NumCovDisplaced;
  localparam int unsigned ParD0 = 4;
  localparam int unsigned Gain5W = 23;
  localparam int unsigned Gain5TermW = 25;
  localparam int unsigned Gain5Frac = 17;
  localparam int unsigned Gain5Offset = 18;
  localparam int unsigned SlopeW = 18;
  localparam int unsigned SlopeShift = 16;
  localparam int unsigned ArgW = 22;

  // 1/r and the slope in d0 are formed ahead of the update, so the thread waits for them
  localparam int unsigned SlopeStages = 8;
  localparam int unsigned FrontStages = SlopeStages + 1;

  // the phi residual of step 2b starts from the state one stage before the update entry
  localparam int unsigned Residual5Stages = 17;

  typedef logic [NumPar5-1:0][ParW-1:0] kf5_par_t;
  typedef logic [NumCov5-1:0][CovW-1:0] kf5_cov_t;
  typedef logic [NumPar5-1:0][CovW-1:0] kf5_col_t;

  typedef struct packed {
    kf5_par_t x;
    kf5_cov_t cov;
    kf_chi2_t chi2_layer;
  } kf5_ctx_t;

  // start variance of d0, which the default constant set holds for the displaced build
  localparam logic [NumSeedTypesMax-1:0][CovW-1:0] DefaultCovInitD0 = {
    {NumTripletTypes{CovW'(261051)}}, {FirstTripletType{CovW'(65536)}}
  };

  function automatic int unsigned cov_index_of(input int unsigned i, input int unsigned j,
                                               input int unsigned n);
    int unsigned lo;
    int unsigned hi;
    lo = (i < j) ? i : j;
    hi = (i < j) ? j : i;
    return lo * n - (lo * (lo - 1)) / 2 + (hi - lo);
  endfunction

  function automatic int unsigned cov_index(input int unsigned i, input int unsigned j);
    int unsigned lo;
    int unsigned hi;
    lo = (i < j) ? i : j;
    hi = (i < j) ? j : i;
    return lo * NumPar - (lo * (lo - 1)) / 2 + (hi - lo);
  endfunction

  function automatic wide_t sat_wide(input wide_t value, input int unsigned width);
    wide_t hi;
    wide_t lo;
    hi = (wide_t'(1) <<< (width - 1)) - wide_t'(1);
    lo = -hi - wide_t'(1);
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  function automatic wide_t shift_wide(input wide_t value, input logic signed [ExpW-1:0] amount);
    if (amount >= 0) return value <<< amount;
    return value >>> (-amount);
  endfunction

  function automatic logic [LenW-1:0] bit_length(input logic [DetW-1:0] value);
    logic [LenW-1:0] len;
    len = '0;
    for (int unsigned i = 0; i < DetW; i++) begin
      if (value[i]) len = LenW'(i + 1);
    end
    return len;
  endfunction

endpackage
