package gct_model_pkg;

  import gct_pkg::*;
  import gct_const_pkg::*;

  localparam int unsigned NumCauses = 3;
  localparam int unsigned CauseHeader = 0;
  localparam int unsigned CauseCrc = 1;
  localparam int unsigned CauseFrame = 2;
  localparam int unsigned TypeSlots = 16;
  localparam int unsigned RegionPhiSpan = 1 << PhiLocalW;
  localparam logic [31:0] CrcPoly = 32'h04C1_1DB7;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;
  localparam int unsigned CntMax = (1 << CntW) - 1;
  localparam int unsigned UnroutedMax = (1 << (CntW - 1)) - 1;
  localparam longint unsigned GrantCountMax = (longint'(1) << GrantCntW) - 1;
  localparam longint CovMax = (longint'(1) <<< (CovW - 1)) - 1;
  localparam int unsigned Chi2LayerMax = (1 << Chi2LayerW) - 1;
  localparam int unsigned Chi2Max = (1 << Chi2W) - 1;
  localparam int Inv11 = 0;
  localparam int Inv12 = 1;
  localparam int Inv22 = 2;
  localparam longint AsinA2 = 107802;
  localparam longint AsinA4 = 119696;
  localparam longint AsinA6 = 175797;

  // copy classes of a memory in rank order
  typedef enum int unsigned {
    COPY_PRIMARY,
    COPY_LOWER,
    COPY_UPPER
  } copy_class_e;
  localparam int unsigned NumClasses = 3;

  function automatic copy_class_e copy_class(stub_t copy);
    if (copy.primary) return COPY_PRIMARY;
    return $signed(copy.phi) < 0 ? COPY_LOWER : COPY_UPPER;
  endfunction

  function automatic longint sat(longint value, int unsigned width);
    longint high;
    longint low;
    high = (longint'(1) <<< (width - 1)) - 1;
    low  = -(longint'(1) <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint mag(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int unsigned sat_count(int unsigned value, int unsigned limit);
    return value > limit ? limit : value;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int bitlen(longint value);
    int bits;
    bits = 0;
    while (value > 0) begin
      bits++;
      value = value >> 1;
    end
    return bits;
  endfunction

  function automatic longint shl(longint value, int shift);
    if (shift >= 0) return value <<< shift;
    if (shift <= -63) return value < 0 ? -1 : 0;
    return value >>> -shift;
  endfunction

  // a left shift past 63 bits always saturates and is decided by the sign alone
  function automatic longint sat_shl(longint value, int shift, int unsigned width);
    if (shift > 0 && value != 0 && bitlen(mag(value)) + shift > 62) begin
      return value < 0 ? -(longint'(1) <<< (width - 1)) : (longint'(1) <<< (width - 1)) - 1;
    end
    return sat(shl(value, shift), width);
  endfunction

  // (asin(a) / a - 1) * 2^18, with a in units of pi / 2^18
  function automatic longint arc_series(longint a);
    longint q, h2, h1;
    q  = (a * a + (longint'(1) <<< 17)) >>> 18;
    h2 = (AsinA6 * q + (longint'(1) <<< 15)) >>> 16;
    h1 = ((AsinA4 + h2) * q + (longint'(1) <<< 15)) >>> 16;
    return ((AsinA2 + h1) * q + (longint'(1) <<< 15)) >>> 16;
  endfunction

  // stub predicted on the exact circle, fit step 2
  function automatic void fit_predict(longint rinv, longint phi0, longint tanl, longint z0,
                                      longint r, output longint p1, output longint p2);
    longint a, b, w;
    a  = (rinv * r + (longint'(1) <<< 11)) >>> 12;
    b  = (tanl * r + (longint'(1) <<< 8)) >>> 9;
    w  = arc_series(a);
    p1 = sat(phi0 - a - ((a * w + (longint'(1) <<< 17)) >>> 18), ParW);
    p2 = sat(z0 + b + ((b * w + (longint'(1) <<< 17)) >>> 18), ParW);
  endfunction

  class fit_state;
    longint x[4];
    longint p[4][4];
    int unsigned chi2_layer[NumLayers];

    function new();
      foreach (chi2_layer[layer]) chi2_layer[layer] = 0;
    endfunction
  endclass

  // displaced build, constants that the prompt bank does not hold
  typedef struct packed {
    logic [NumSeedTypesMax-1:0][WindowW-1:0]   trip_dphi;
    logic [NumSeedTypesMax-1:0][WindowW-1:0]   trip_dz;
    logic [NumSeedTypesMax-1:0][CutW-1:0]      d0_max;
    logic [NumSeedTypesMax-1:0][TripGainW-1:0] d0_gain;
    logic [NumSeedTypesMax-1:0][TripGainW-1:0] rinv_corr;
    logic [NumSeedTypesMax-1:0][TripGainW-1:0] phi0_corr;
    logic [NumSeedTypesMax-1:0][CovW-1:0]      cov_init_d0;
    logic [NumLayers-1:0][D0ProjW-1:0]         d0_proj;
  } disp_bank_t;

  // default constant set of the displaced build
  function automatic void displaced_defaults(output const_bank_t consts, output disp_bank_t disp);
    int unsigned match_quota[NumSeedTypesDisplaced] = '{8, 8, 12, 12, 0, 0, 0, 0, 8, 4, 4};
    int unsigned fit_quota[NumSeedTypesDisplaced] = '{1, 1, 3, 3, 0, 0, 0, 0, 2, 1, 1};
    int unsigned trip_dphi[NumTripletTypes] = '{748, 849, 1111};
    int unsigned trip_dz[NumTripletTypes] = '{6432, 10034, 6990};
    int unsigned d0_gain[NumTripletTypes] = '{7088, 11274, 5717};
    int unsigned rinv_corr[NumTripletTypes] = '{16084, 9351, 12717};
    int unsigned phi0_corr[NumTripletTypes] = '{9267, 7032, 8445};
    int unsigned z0_max[NumTripletTypes] = '{14549, 24010, 12110};
    int unsigned win_phi[NumTripletTypes][NumLayers] = '{
        '{334, 130, 77, 147, 270, 555},
        '{606, 272, 147, 147, 270, 510},
        '{220, 101, 77, 153, 270, 510}
    };
    int unsigned win_z[NumTripletTypes][NumLayers] = '{
        '{2930, 1730, 453, 4042, 6432, 9819},
        '{10330, 8011, 5434, 4042, 4676, 10034},
        '{1613, 1023, 453, 3235, 4676, 6990}
    };
    int unsigned d0_proj[NumLayers] = '{185751, 120346, 85446, 62828, 49678, 39558};

    consts = DefaultConsts;
    disp = '0;
    for (int unsigned stype = 0; stype < NumSeedTypesDisplaced; stype++) begin
      consts.weight[stype] = WeightW'(1);
      for (int unsigned region = 0; region < NumRegions; region++) begin
        consts.match_quota[region][stype] = MatchQuotaW'(match_quota[stype]);
        consts.fit_quota[region][stype] = FitQuotaW'(fit_quota[stype]);
      end
      disp.cov_init_d0[stype] = CovW'(stype < FirstTripletType ? 65536 : 261051);
    end
    for (int unsigned trip = 0; trip < NumTripletTypes; trip++) begin
      int unsigned stype;
      stype = FirstTripletType + trip;
      disp.trip_dphi[stype] = WindowW'(trip_dphi[trip]);
      disp.trip_dz[stype] = WindowW'(trip_dz[trip]);
      disp.d0_max[stype] = CutW'(2560);
      disp.d0_gain[stype] = TripGainW'(d0_gain[trip]);
      disp.rinv_corr[stype] = TripGainW'(rinv_corr[trip]);
      disp.phi0_corr[stype] = TripGainW'(phi0_corr[trip]);
      consts.z0_max[stype] = CutW'(z0_max[trip]);
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        consts.win_phi[stype][layer] = WindowW'(win_phi[trip][layer]);
        consts.win_z[stype][layer] = WindowW'(win_z[trip][layer]);
      end
    end
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      disp.d0_proj[layer] = D0ProjW'(d0_proj[layer]);
    end
  endfunction

  class fit5_state;
    longint x[NumParDisplaced];
    longint p[NumParDisplaced][NumParDisplaced];
    int unsigned chi2_layer[NumLayers];
    int unsigned chi2;

    function new();
      foreach (chi2_layer[layer]) chi2_layer[layer] = 0;
      foreach (x[i]) x[i] = 0;
      foreach (p[i, j]) p[i][j] = 0;
      chi2 = 0;
    endfunction
  endclass

  // reciprocal of fit step 6, 1 / value = y1 * 2^-(n + 16)
  function automatic void fit_reciprocal(const_bank_t consts, longint value, output int n,
                                         output longint y1);
    longint d, y0, t, u;
    n  = bitlen(value);
    d  = shl(value, 18 - n);
    y0 = longint'(consts.fit_recip[d[16:9]]);
    t  = (d * y0) >>> 17;
    u  = clamp((longint'(1) <<< 18) - t, 0, (longint'(1) <<< 18) - 1);
    y1 = (y0 * u + (longint'(1) <<< 16)) >>> 17;
    if (y1 > (longint'(1) <<< 18) - 1) y1 = (longint'(1) <<< 18) - 1;
  endfunction

  // slope g of the azimuth in d0, five-parameter fit step 1b
  function automatic longint d0_slope(const_bank_t consts, longint r);
    int nr;
    longint y1r, g;
    if (r == 0) return 0;
    fit_reciprocal(consts, r, nr, y1r);
    g = (y1r * longint'(D0SlopeCoef) + (longint'(1) <<< (nr + 5))) >>> (nr + 6);
    return g > (longint'(1) <<< 18) - 1 ? (longint'(1) <<< 18) - 1 : g;
  endfunction

  // stub predicted on the exact circle with impact parameter, five-parameter fit step 2b
  function automatic void fit5_predict(longint x[NumParDisplaced], longint r, longint g,
                                       output longint p1, output longint p2);
    longint a, b, w, af, dl, v, ep, ep2, a0, a1, a_sat, w_a, lam, b_lam;
    a     = (x[0] * r + (longint'(1) <<< 11)) >>> 12;
    b     = (x[2] * r + (longint'(1) <<< 8)) >>> 9;
    w     = arc_series(a);

    af    = (x[0] * r + (longint'(1) <<< 7)) >>> 8;
    dl    = (x[4] * g + (longint'(1) <<< 11)) >>> 12;
    v     = (dl * dl * longint'(CurvD0Coef) + (longint'(1) <<< 36)) >>> 37;
    ep    = (af * dl * longint'(CurvD0Coef) + (longint'(1) <<< 35)) >>> 36;
    ep2   = (ep * ep + (longint'(1) <<< 17)) >>> 18;
    a0    = sat(af + dl + ((af * v + (longint'(1) <<< 17)) >>> 18), 22);
    a1    = sat(a0 - ((a0 * ep + (longint'(1) <<< 17)) >>> 18)
                + ((a0 * ep2 + (longint'(1) <<< 17)) >>> 18), 22);
    a_sat = sat((a1 + (longint'(1) <<< 3)) >>> 4, ParW);
    w_a   = arc_series(a_sat);
    lam   = (longint'(1) <<< 18) - ((v + ep + 1) >>> 1);
    b_lam = (b * lam + (longint'(1) <<< 17)) >>> 18;

    p1 = sat(x[1] - ((a1 + ((a1 * w_a + (longint'(1) <<< 17)) >>> 18) + (longint'(1) <<< 3)) >>> 4),
             ParW);
    p2 = sat(x[3] + b_lam + ((b_lam * w + (longint'(1) <<< 17)) >>> 18), ParW);
  endfunction

  function automatic longint fit5_comb(longint v1, longint v2, longint g[3], int f[3], int n,
                                       int a, int b, int offset, int unsigned term_width,
                                       int unsigned width);
    return sat(sat_shl(v1 * g[a], f[a] - n + offset, term_width)
               + sat_shl(v2 * g[b], f[b] - n + offset, term_width), width);
  endfunction

  function automatic fit5_state fit5_start(const_bank_t consts, disp_bank_t disp,
                                           int unsigned stype, helix5_t seed);
    fit5_state state;
    state = new();
    state.x[0] = longint'($signed(seed.rinv));
    state.x[1] = longint'($signed(seed.phi0));
    state.x[2] = longint'($signed(seed.tanl));
    state.x[3] = longint'($signed(seed.z0));
    state.x[4] = longint'($signed(seed.d0));
    for (int k = 0; k < 4; k++) state.p[k][k] = longint'(consts.cov_init[stype][k]);
    state.p[4][4] = longint'(disp.cov_init_d0[stype]);
    for (int k = 0; k < NumParDisplaced; k++) if (state.p[k][k] > CovMax) state.p[k][k] = CovMax;
    return state;
  endfunction

  // one layer update of the five-parameter fit, p is kept full and symmetric
  function automatic void fit5_update(const_bank_t consts, fit5_state state, int unsigned layer,
                                      stub_t h);
    localparam int Np = NumParDisplaced;
    longint r, m1, m2, g_r, p1, p2, e1, e2;
    longint c1[Np], c2[Np], k1[Np], k2[Np];
    longint old[Np][Np];
    longint s11, s12, s22, det, y1, w1, w2;
    longint g[3];
    longint adj[3];
    int f[3];
    int n;

    r   = longint'(h.r);
    m1  = longint'($signed(h.phi)) <<< 2;
    m2  = longint'($signed(h.z)) <<< 3;
    g_r = d0_slope(consts, r);

    fit5_predict(state.x, r, g_r, p1, p2);
    e1 = sat(m1 - p1, ParW);
    e2 = sat(m2 - p2, ParW);

    for (int i = 0; i < Np; i++) begin
      c1[i] = sat(state.p[i][1] - ((state.p[i][0] * r) >>> 12) - ((state.p[i][4] * g_r) >>> 16),
                  CovW);
      c2[i] = sat(state.p[i][3] + ((state.p[i][2] * r) >>> 9), CovW);
    end

    s11 = sat(c1[1] - ((c1[0] * r) >>> 12) - ((c1[4] * g_r) >>> 16)
              + longint'(consts.var_phi[layer]), CovW);
    s12 = sat(c2[1] - ((c2[0] * r) >>> 12) - ((c2[4] * g_r) >>> 16), CovW);
    s22 = sat(c2[3] + ((c2[2] * r) >>> 9) + longint'(consts.var_z[layer]), CovW);

    det = s11 * s22 - s12 * s12;
    if (det <= 0) begin
      state.chi2_layer[layer] = Chi2LayerMax;
      return;
    end
    fit_reciprocal(consts, det, n, y1);

    adj[Inv11] = s22;
    adj[Inv12] = -s12;
    adj[Inv22] = s11;
    for (int a = 0; a < 3; a++) begin
      if (adj[a] == 0) begin
        g[a] = 0;
        f[a] = 0;
      end else begin
        f[a] = bitlen(mag(adj[a])) - 17;
        g[a] = sat((shl(adj[a], -f[a]) * y1) >>> 17, ParW);
      end
    end

    for (int j = 0; j < Np; j++) begin
      k1[j] = fit5_comb(c1[j], c2[j], g, f, n, Inv11, Inv12, 18, 25, 23);
      k2[j] = fit5_comb(c1[j], c2[j], g, f, n, Inv12, Inv22, 18, 25, 23);
    end

    w1 = fit5_comb(e1, e2, g, f, n, Inv11, Inv12, 21, 26, 24);
    w2 = fit5_comb(e1, e2, g, f, n, Inv12, Inv22, 21, 26, 24);
    state.chi2_layer[layer] = int'(clamp((e1 * w1 + e2 * w2) >>> 14, 0, Chi2LayerMax));

    for (int j = 0; j < Np; j++) begin
      state.x[j] = sat(state.x[j] + ((k1[j] * e1 + k2[j] * e2 + (longint'(1) <<< 16)) >>> 17),
                       ParW);
    end

    old = state.p;
    for (int i = 0; i < Np; i++) begin
      for (int j = i; j < Np; j++) begin
        state.p[i][j] = sat(old[i][j] - ((c1[i] * k1[j] + c2[i] * k2[j]) >>> 17), CovW);
        state.p[j][i] = state.p[i][j];
      end
    end
  endfunction

  // the five-parameter fit of one candidate, from its seed helix and its stubs of the hit layers
  function automatic fit5_state fit5(const_bank_t consts, disp_bank_t disp, int unsigned stype,
                                     helix5_t seed, logic [NumLayers-1:0] hit,
                                     stub_t [NumLayers-1:0] stubs);
    fit5_state state;
    int unsigned total;
    state = fit5_start(consts, disp, stype, seed);
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      if (hit[layer]) fit5_update(consts, state, layer, stubs[layer]);
    end
    total = 0;
    foreach (state.chi2_layer[layer]) total += state.chi2_layer[layer];
    state.chi2 = sat_count(total, Chi2Max);
    return state;
  endfunction

  class slot_in;
    bit          [NumLinks-1:0] enable;
    int unsigned                threshold;
    bit                         stub_valid [NumLinks][SlotCycles];
    stub_word_t                 stub       [NumLinks][SlotCycles];
    bit                         frame_valid[NumLinks][SlotCycles];
    bit                         frame_kind [NumLinks][SlotCycles];
    bit          [        31:0] frame      [NumLinks][SlotCycles];

    // every field is cleared because 4-state fields start random under x-initial unique
    function new();
      enable = '0;
      threshold = 0;
      for (int unsigned link = 0; link < NumLinks; link++) begin
        for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
          stub_valid[link][cycle] = 1'b0;
          stub[link][cycle] = '0;
          frame_valid[link][cycle] = 1'b0;
          frame_kind[link][cycle] = 1'b0;
          frame[link][cycle] = '0;
        end
      end
    endfunction

    function void put_header(int unsigned link, int unsigned cycle, bit [TagW-1:0] tag);
      frame_valid[link][cycle] = 1'b1;
      frame_kind[link][cycle]  = FRAME_HEADER;
      frame[link][cycle]       = 32'(tag);
    endfunction

    function void put_stub(int unsigned link, int unsigned cycle, stub_word_t word);
      stub_valid[link][cycle] = 1'b1;
      stub[link][cycle]       = word;
    endfunction

    function void put_trailer(int unsigned link, int unsigned cycle, bit [31:0] crc);
      frame_valid[link][cycle] = 1'b1;
      frame_kind[link][cycle]  = FRAME_TRAILER;
      frame[link][cycle]       = crc;
    endfunction
  endclass

  class slot_out;
    bit                          valid;
    bit           [    TagW-1:0] tag;
    bit           [    EvtW-1:0] number;
    bit                          bank;
    bit           [  TrackW-1:0] words       [                 $];
    bit           [ReadoutW-1:0] record      [ReadoutRecordWords];

    int unsigned                 link_fail   [          NumLinks] [     NumCauses];
    int unsigned                 port_trunc  [           NumMems];
    int unsigned                 budget_trunc[           NumMems];
    int unsigned                 pair_trunc  [        NumRegions] [     TypeSlots];
    int unsigned                 sbuf_trunc  [        NumRegions] [     TypeSlots];
    int unsigned                 match_trunc [        NumRegions] [     TypeSlots];
    int unsigned                 fit_trunc   [        NumRegions] [     TypeSlots];
    int unsigned                 guests      [        NumRegions];
    int unsigned                 merges      [        NumRegions];
    int unsigned                 dup_removed [        NumRegions];
    int unsigned                 region_cap  [        NumRegions];
    int unsigned                 overflow;
    int unsigned                 unrouted;

    stub_t                       mem         [           NumMems] [             $];
    seed_t                       seeds       [        NumRegions] [     TypeSlots] [$];
    cand_t                       cands       [        NumRegions] [             $];
    fitted_t                     fitted      [        NumRegions] [ThreadsPerLane];

    bit           [NumLinks-1:0] link_err;
    trunc_flags_t                flags;
    int unsigned                 tracks;
    int unsigned                 grants      [                 $];
    int unsigned                 grant_slots [                 $];
    int unsigned                 type_grants [         TypeSlots];
    cand_t                       lane        [        NumRegions] [ThreadsPerLane];
    bit                          removed     [        NumRegions] [ThreadsPerLane];
    fitted_t                     sent        [                 $];

    // displaced build
    seed3_t                      seeds3      [        NumRegions] [     TypeSlots] [$];
    fit5_state                   fits5       [        NumRegions] [ThreadsPerLane];
    longint                      track_d0    [        NumRegions] [     TypeSlots] [SeedsPerEngine];

    function new();
      valid = 1'b0;
      tag = '0;
      number = '0;
      bank = 1'b0;
      overflow = 0;
      unrouted = 0;
      link_err = '0;
      flags = '0;
      tracks = 0;
      foreach (record[word]) record[word] = '0;
      foreach (link_fail[link, cause]) link_fail[link][cause] = 0;
      foreach (type_grants[stype]) type_grants[stype] = 0;
      for (int unsigned m = 0; m < NumMems; m++) begin
        port_trunc[m]   = 0;
        budget_trunc[m] = 0;
      end
      for (int unsigned region = 0; region < NumRegions; region++) begin
        for (int unsigned stype = 0; stype < TypeSlots; stype++) begin
          pair_trunc[region][stype]  = 0;
          sbuf_trunc[region][stype]  = 0;
          match_trunc[region][stype] = 0;
          fit_trunc[region][stype]   = 0;
        end
        guests[region] = 0;
        merges[region] = 0;
        dup_removed[region] = 0;
        region_cap[region] = 0;
        for (int unsigned slot = 0; slot < ThreadsPerLane; slot++) begin
          fitted[region][slot] = '0;
          lane[region][slot] = '0;
          removed[region][slot] = 1'b0;
        end
      end
    endfunction
  endclass

  class gct_model;
    const_bank_t             bank        [  2];
    bit                      active;
    int unsigned             num_types          = NumSeedTypes;
    build_e                  build;
    disp_bank_t              disp        [  2];

    // pointer over the seed types and visit credit of each region
    int unsigned             arb_ptr            [NumRegions];
    int unsigned             arb_credit         [NumRegions];
    bit           [EvtW-1:0] next_number;

    // grant counters per seed type, 32 bits saturating
    bit      [GrantCntW-1:0] grant_counter      [TypeSlots];

    // alignment-lost tracking, loss is ALIGN_CFG bits 11:8
    int unsigned             loss               = 4;
    int unsigned             empty_run;
    bit                      align_lost;

    protected bit [    31:0] crc_table   [256];

    function new(build_e build_choice = BUILD_PROMPT);
      build = build_choice;
      num_types = build == BUILD_DISPLACED ? NumSeedTypesDisplaced : NumSeedTypes;
      for (int unsigned value = 0; value < 256; value++) begin
        bit [31:0] crc;
        crc = 32'(value) << 24;
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[31] ? (crc << 1) ^ CrcPoly : crc << 1;
        end
        crc_table[value] = crc;
      end
      reset();
    endfunction

    function void reset();
      bank[0] = DefaultConsts;
      bank[1] = DefaultConsts;
      if (build == BUILD_DISPLACED) displaced_defaults(bank[0], disp[0]);
      else disp[0] = '0;
      bank[1] = bank[0];
      disp[1] = disp[0];
      active = 1'b0;
      foreach (arb_ptr[region]) arb_ptr[region] = 0;
      foreach (arb_credit[region]) arb_credit[region] = 0;
      next_number = '0;
      empty_run = 0;
      align_lost = 1'b0;
      clear_counters();
    endfunction

    function void clear_counters();
      foreach (grant_counter[stype]) grant_counter[stype] = '0;
    endfunction

    function void add_grants(slot_out out);
      foreach (grant_counter[stype]) begin
        longint unsigned sum;
        sum = longint'(grant_counter[stype]) + longint'(out.type_grants[stype]);
        grant_counter[stype] = sum > GrantCountMax ? GrantCntW'(GrantCountMax) : GrantCntW'(sum);
      end
    endfunction

    function void set_const(bit b, const_bank_t value);
      bank[b] = value;
    endfunction

    function void swap();
      active = ~active;
    endfunction

    // constants check of a bank before a swap, 0 or the lowest failing code
    function int unsigned check_constants(const_bank_t value);
      int unsigned weights;
      int unsigned caps;
      int unsigned region_grants;
      int unsigned rounds;
      int unsigned rest;

      for (int unsigned region = 0; region < NumRegions; region++) begin
        int unsigned quotas;
        quotas = 0;
        for (int unsigned stype = 0; stype < num_types; stype++) begin
          quotas += value.fit_quota[region][stype];
        end
        if (quotas > ThreadsPerLane) return 1;
      end

      weights = 0;
      for (int unsigned stype = 0; stype < num_types; stype++) begin
        if (value.weight[stype] == 0) return 2;
        weights += value.weight[stype];
      end
      if (NumRegions * weights > MatchPasses) return 2;

      caps = 0;
      for (int unsigned region = 0; region < NumRegions; region++) caps += value.region_cap[region];
      if (caps > MaxTracks) return 3;

      // a seed type of weight w gets at most rounds * w + min(w, rest) of its region's grants
      region_grants = MatchPasses / NumRegions;
      if (num_types * SeedsPerPass > region_grants) begin
        rounds = region_grants / weights;
        rest = region_grants - rounds * weights;
        for (int unsigned stype = 0; stype < num_types; stype++) begin
          int unsigned weight;
          weight = value.weight[stype];
          if (rounds * weight + (weight < rest ? weight : rest) > SeedsPerPass) return 4;
        end
      end
      return 0;
    endfunction

    function void align();
      next_number = '0;
      empty_run   = 0;
    endfunction

    // frame crc

    function bit [31:0] crc32_update(bit [31:0] crc, bit [63:0] data, int unsigned num_bytes);
      for (int index = int'(num_bytes) - 1; index >= 0; index--) begin
        bit [7:0] value;
        value = data[index*8+:8];
        crc   = (crc << 8) ^ crc_table[crc[31:24]^value];
      end
      return crc;
    endfunction

    function bit [31:0] crc32(bit [31:0] header, stub_word_t stubs[$]);
      bit [31:0] crc;
      crc = crc32_update(CrcInit, 64'(header), 4);
      foreach (stubs[index]) crc = crc32_update(crc, stubs[index], 8);
      return crc;
    endfunction

    // event tag vote

    function bit vote(slot_in in, output bit [TagW-1:0] tag);
      tag = '0;
      for (int unsigned link = 0; link < NumLinks; link++) begin
        int unsigned shared;
        if (!has_header(in, link)) continue;
        shared = 0;
        for (int unsigned other = 0; other < NumLinks; other++) begin
          if (has_header(in, other) && in.frame[other][0][TagW-1:0] == in.frame[link][0][TagW-1:0])
            shared++;
        end
        if (shared >= in.threshold) begin
          tag = in.frame[link][0][TagW-1:0];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    protected function bit has_header(slot_in in, int unsigned link);
      return in.enable[link] && in.frame_valid[link][0] && in.frame_kind[link][0] == FRAME_HEADER;
    endfunction

    // link checks

    function void check_link(slot_in in, int unsigned link, bit [TagW-1:0] tag,
                             output bit [NumCauses-1:0] fail);
      bit [31:0] crc;
      int trailer;

      fail = '0;
      trailer = -1;
      crc = CrcInit;

      if (in.frame_valid[link][0] && in.frame_kind[link][0] == FRAME_HEADER) begin
        crc = crc32_update(crc, 64'(in.frame[link][0]), 4);
        if (in.frame[link][0][TagW-1:0] != tag) fail[CauseHeader] = 1'b1;
      end else begin
        fail[CauseHeader] = 1'b1;
      end

      for (int cycle = 0; cycle < int'(SlotCycles); cycle++) begin
        if (in.stub_valid[link][cycle]) begin
          if (trailer >= 0) fail[CauseFrame] = 1'b1;
          else crc = crc32_update(crc, in.stub[link][cycle], 8);
        end
        if (in.frame_valid[link][cycle]) begin
          if (in.frame_kind[link][cycle] == FRAME_HEADER) begin
            if (cycle > 0) fail[CauseFrame] = 1'b1;
          end else if (trailer >= 0) begin
            fail[CauseFrame] = 1'b1;
          end else begin
            trailer = cycle;
            if (in.frame[link][cycle] != crc) fail[CauseCrc] = 1'b1;
          end
        end
      end

      if (trailer < 0) fail[CauseFrame] = 1'b1;
    endfunction

    // stub routing

    function void copies_of(stub_word_t word, origin_t origin, output int unsigned mems[$],
                            output stub_t copies[$]);
      int unsigned home;
      longint local_phi;
      longint z;
      longint z_band;
      int unsigned regions[$];
      longint phis[$];

      mems   = {};
      copies = {};
      if (word.layer >= NumLayers) return;

      home = int'(word.phi[PhiW-1:PhiLocalW]);
      local_phi = longint'(word.phi[PhiLocalW-1:0]);
      z = longint'($signed(word.z));
      z_band = longint'(bank[active].z_band);

      regions.push_back(home);
      phis.push_back(local_phi);
      if (local_phi < longint'(bank[active].edge_band)) begin
        regions.push_back((home + NumRegions - 1) % NumRegions);
        phis.push_back(local_phi + RegionPhiSpan);
      end
      if (local_phi >= RegionPhiSpan - longint'(bank[active].edge_band)) begin
        regions.push_back((home + 1) % NumRegions);
        phis.push_back(local_phi - RegionPhiSpan);
      end

      foreach (regions[index]) begin
        stub_t copy;
        copy.phi = PhiStoredW'(phis[index]);
        copy.z = word.z;
        copy.r = word.r;
        copy.bend = word.bend;
        copy.origin = origin;
        copy.primary = index == 0;
        if (word.layer < 2) begin
          if (z < z_band) begin
            mems.push_back(regions[index] * MemsPerRegion + mem_of_layer(word.layer, 1'b0));
            copies.push_back(copy);
          end
          if (z >= -z_band) begin
            mems.push_back(regions[index] * MemsPerRegion + mem_of_layer(word.layer, 1'b1));
            copies.push_back(copy);
          end
        end else begin
          mems.push_back(regions[index] * MemsPerRegion + mem_of_layer(word.layer, 1'b0));
          copies.push_back(copy);
        end
      end
    endfunction

    // stubs must come in (arrival cycle, link) order
    function void route(stub_word_t words[$], origin_t origins[$], slot_out out);
      int unsigned band[NumMems][NumClasses];
      int unsigned first;

      foreach (band[m, cls]) band[m][cls] = 0;

      first = 0;
      while (first < words.size()) begin
        int unsigned last;
        int unsigned primaries[NumMems];
        int unsigned offered[NumMems][NumClasses];
        int unsigned ports[NumMems][NumClasses];
        int unsigned mems[NumClasses][$];
        stub_t copies[NumClasses][$];

        last = first;
        while (last + 1 < words.size() && origins[last+1].cycle == origins[first].cycle) last++;
        foreach (primaries[m]) primaries[m] = 0;
        foreach (offered[m, cls]) offered[m][cls] = 0;
        foreach (mems[cls]) begin
          mems[cls] = {};
          copies[cls] = {};
        end

        // copies of the cycle by class, each class by link
        for (int unsigned index = first; index <= last; index++) begin
          int unsigned stub_mems[$];
          stub_t stub_copies[$];
          if (words[index].layer >= NumLayers) begin
            out.unrouted++;
            continue;
          end
          copies_of(words[index], origins[index], stub_mems, stub_copies);
          foreach (stub_mems[copy]) begin
            copy_class_e cls;
            cls = copy_class(stub_copies[copy]);
            mems[cls].push_back(stub_mems[copy]);
            copies[cls].push_back(stub_copies[copy]);
          end
        end

        // the bands share the ports that the primary copies leave
        foreach (mems[COPY_PRIMARY][copy]) primaries[mems[COPY_PRIMARY][copy]]++;
        foreach (ports[m]) begin
          int unsigned free;
          free = PortLimit - sat_count(primaries[m], PortLimit);
          ports[m][COPY_PRIMARY] = PortLimit;
          ports[m][COPY_LOWER] = (free + 1) / 2;
          ports[m][COPY_UPPER] = free / 2;
        end

        foreach (mems[cls]) begin
          foreach (mems[cls][copy]) begin
            int unsigned m;
            m = mems[cls][copy];
            if (offered[m][cls] >= ports[m][cls]) begin
              out.port_trunc[m]++;
            end else if (out.mem[m].size() >= MemDepth ||
                         (cls != COPY_PRIMARY && band[m][cls] >= BandLimit)) begin
              out.budget_trunc[m]++;
            end else begin
              out.mem[m].push_back(copies[cls][copy]);
              band[m][cls]++;
            end
            offered[m][cls]++;
          end
        end

        first = last + 1;
      end
    endfunction

    // seeding engines

    function int unsigned seed_mem(int unsigned region, int unsigned stype, bit outer);
      seed_layers_t layers;
      logic [LayerW-1:0] layer;
      layers = SeedLayers[stype];
      layer  = outer ? layers.outer : layers.inner;
      return region * MemsPerRegion + mem_of_layer(layer, layers.half == HalfPlus);
    endfunction

    function bit pair_ok(int unsigned stype, stub_t inner, stub_t outer);
      longint dphi, dz, dphi_max, dz_max;
      dphi = longint'($signed(outer.phi)) - longint'($signed(inner.phi));
      dz = longint'($signed(outer.z)) - longint'($signed(inner.z));
      dphi_max = longint'(bank[active].pair_dphi[stype]);
      dz_max = longint'(bank[active].pair_dz[stype]);
      return mag(dphi) <= dphi_max && mag(dz) <= dz_max;
    endfunction

    // compatible pairs in (visit, outer address) order. The first group visits every primary
    // inner copy with the primary outer copies, the second every upper-band inner copy with the
    // primary and upper-band outer copies, the third the primary inner copies with the upper-band
    // outer copies they pair with. Lower-band copies take no part.
    function void pair_order(int unsigned stype, stub_t inner[$], stub_t outer[$],
                             output int unsigned visits[$], output int unsigned inner_addr[$],
                             output int unsigned outer_addr[$]);
      int unsigned visit;

      visits = {};
      inner_addr = {};
      outer_addr = {};
      visit = 0;
      for (int group = 0; group < 3; group++) begin
        foreach (inner[i]) begin
          copy_class_e inner_class;
          bit paired;
          inner_class = copy_class(inner[i]);
          if (inner_class != (group == 1 ? COPY_UPPER : COPY_PRIMARY)) continue;
          paired = 1'b0;
          foreach (outer[j]) begin
            copy_class_e outer_class;
            outer_class = copy_class(outer[j]);
            if (outer_class == COPY_LOWER) continue;
            if (group == 0 && outer_class != COPY_PRIMARY) continue;
            if (group == 2 && outer_class != COPY_UPPER) continue;
            if (!pair_ok(stype, inner[i], outer[j])) continue;
            visits.push_back(visit);
            inner_addr.push_back(i);
            outer_addr.push_back(j);
            paired = 1'b1;
          end
          if (group < 2 || paired) visit++;
        end
      end
    endfunction

    // issue cycle of pair k from its visit and the cycle of pair k - 1
    function int unsigned issue_cycle(int unsigned k, int unsigned visit, int unsigned last);
      return (k == 0 || visit + 1 > last + 1) ? visit + 1 : last + 1;
    endfunction

    function helix_t tracklet(int unsigned stype, stub_t a, stub_t b);
      helix_t par;
      longint dr, idx, inv, rinv, tanl, phi0, z0;
      longint a_phi, b_phi, a_z, b_z, a_r, b_r;

      a_phi = longint'($signed(a.phi));
      b_phi = longint'($signed(b.phi));
      a_z = longint'($signed(a.z));
      b_z = longint'($signed(b.z));
      a_r = longint'(a.r);
      b_r = longint'(b.r);

      dr = b_r - a_r;
      idx = dr - longint'(bank[active].gap_base[stype]);
      if (idx < 0) idx = 0;
      if (idx > GapEntries - 1) idx = GapEntries - 1;
      inv = longint'(bank[active].gap_recip[stype][idx]);
      rinv = sat((-((b_phi - a_phi) * inv)) >>> 10, ParW);
      tanl = sat(((b_z - a_z) * inv) >>> 12, ParW);
      phi0 = sat((a_phi <<< 2) + ((rinv * a_r) >>> 12), ParW);
      z0 = sat((a_z <<< 3) - ((tanl * a_r) >>> 9), ParW);

      par.rinv = ParW'(rinv);
      par.tanl = ParW'(tanl);
      par.phi0 = ParW'(phi0);
      par.z0 = ParW'(z0);
      return par;
    endfunction

    function bit seed_cut(int unsigned stype, helix_t par);
      return mag(longint'($signed(par.rinv))) <= longint'(bank[active].rinv_max[stype]) &&
          mag(longint'($signed(par.z0))) <= longint'(bank[active].z0_max[stype]);
    endfunction

    function void seed_engine(int unsigned region, int unsigned stype, slot_out out);
      stub_t inner[$];
      stub_t outer[$];
      int unsigned visits[$];
      int unsigned inner_addr[$];
      int unsigned outer_addr[$];
      int unsigned issue;

      inner = out.mem[seed_mem(region, stype, 1'b0)];
      outer = out.mem[seed_mem(region, stype, 1'b1)];
      pair_order(stype, inner, outer, visits, inner_addr, outer_addr);
      issue = 0;

      foreach (visits[k]) begin
        seed_t seed;
        issue = issue_cycle(k, visits[k], issue);
        if (issue > PairLastIssue) begin
          out.pair_trunc[region][stype]++;
          continue;
        end

        seed.par = tracklet(stype, inner[inner_addr[k]], outer[outer_addr[k]]);
        seed.inner_addr = AddrW'(inner_addr[k]);
        seed.outer_addr = AddrW'(outer_addr[k]);
        if (!seed_cut(stype, seed.par)) continue;
        if (out.seeds[region][stype].size() >= SeedsPerEngine) out.sbuf_trunc[region][stype]++;
        else out.seeds[region][stype].push_back(seed);
      end
    endfunction

    // grant sequence, need and weight per requester (region * types + type), the grants of an
    // event in grant order and the index g of each, g = j * regions + region
    function void grant(int unsigned need[$], int unsigned weight[$], output int unsigned order[$],
                        output int unsigned slots[$], input int unsigned regions = NumRegions,
                        input int unsigned limit = MatchPasses);
      int unsigned types;
      int unsigned region_grants;
      int unsigned granted[NumRegions][$];

      order = {};
      slots = {};
      types = need.size() / regions;
      region_grants = limit / regions;

      for (int unsigned region = 0; region < regions; region++) begin
        int unsigned left[$];
        int unsigned pending;
        int unsigned ptr;
        int unsigned credit;
        int unsigned base;

        base = region * types;
        left = {};
        pending = 0;
        for (int unsigned stype = 0; stype < types; stype++) begin
          left.push_back(need[base+stype]);
          pending += need[base+stype];
        end
        ptr = arb_ptr[region];
        credit = arb_credit[region];
        granted[region] = {};

        // carried credit within the weight of this event
        if (credit > weight[base+ptr]) credit = weight[base+ptr];

        while (granted[region].size() < region_grants && pending > 0) begin
          int unsigned stype;
          stype = ptr;
          if (left[stype] == 0) begin
            credit = 0;
            ptr = (stype + 1) % types;
            continue;
          end
          if (credit == 0) credit = weight[base+stype];
          granted[region].push_back(base + stype);
          left[stype]--;
          pending--;
          credit--;
          if (credit == 0 || left[stype] == 0) begin
            credit = 0;
            ptr = (stype + 1) % types;
          end
        end

        arb_ptr[region] = ptr;
        arb_credit[region] = credit;
      end

      // unused grants of a region stay empty
      for (int unsigned j = 0; j < region_grants; j++) begin
        for (int unsigned region = 0; region < regions; region++) begin
          if (j >= granted[region].size()) continue;
          order.push_back(granted[region][j]);
          slots.push_back(j * regions + region);
        end
      end
    endfunction

    // projection and match

    function void project(helix_t par, int unsigned layer, output longint phi_p,
                          output longint z_p);
      longint radius;
      radius = longint'(bank[active].radius[layer]);
      phi_p =
          sat(longint'($signed(par.phi0)) - ((longint'($signed(par.rinv)) * radius) >>> 12), ParW);
      z_p = sat(longint'($signed(par.z0)) + ((longint'($signed(par.tanl)) * radius) >>> 9), ParW);
    endfunction

    // index of the matched stub of one layer, -1 when the window is empty
    function int best_stub(int unsigned stype, int unsigned layer, longint phi_p, longint z_p,
                           stub_t stubs[$]);
      int best;
      longint best_dphi;
      best = -1;
      best_dphi = 0;
      foreach (stubs[address]) begin
        longint dphi, dz;
        dphi = mag((longint'($signed(stubs[address].phi)) <<< 2) - phi_p);
        dz   = mag((longint'($signed(stubs[address].z)) <<< 3) - z_p);
        if (dphi > longint'(bank[active].win_phi[stype][layer])) continue;
        if (dz > longint'(bank[active].win_z[stype][layer])) continue;
        if (best < 0 || dphi < best_dphi) begin
          best = address;
          best_dphi = dphi;
        end
      end
      return best;
    endfunction

    function bit match_seed(int unsigned region, int unsigned stype, int unsigned index,
                            seed_t seed, slot_out out, output cand_t cand);
      seed_layers_t layers;
      int unsigned  matched;

      layers = SeedLayers[stype];
      cand = '0;
      cand.cid.region = RegionW'(region);
      cand.cid.stype = TypeW'(stype);
      cand.cid.index = SeedIdxW'(index);
      cand.par = seed.par;
      cand.hit[layers.inner] = 1'b1;
      cand.stub[layers.inner] = out.mem[seed_mem(region, stype, 1'b0)][seed.inner_addr];
      cand.hit[layers.outer] = 1'b1;
      cand.stub[layers.outer] = out.mem[seed_mem(region, stype, 1'b1)][seed.outer_addr];

      matched = 0;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        longint phi_p, z_p;
        int unsigned m;
        int best;
        if (!layers.proj[layer]) continue;
        project(seed.par, layer, phi_p, z_p);
        m = region * MemsPerRegion + mem_of_layer(LayerW'(layer), z_p >= 0);
        best = best_stub(stype, layer, phi_p, z_p, out.mem[m]);
        if (best < 0) continue;
        cand.hit[layer]  = 1'b1;
        cand.stub[layer] = out.mem[m][best];
        matched++;
      end

      cand.valid = matched >= bank[active].min_layers;
      return cand.valid;
    endfunction

    function void match(slot_out out);
      int unsigned need[$];
      int unsigned weight[$];
      int unsigned eligible[$];
      int unsigned granted[$];

      for (int unsigned region = 0; region < NumRegions; region++) begin
        for (int unsigned stype = 0; stype < num_types; stype++) begin
          int unsigned count;
          count = out.seeds[region][stype].size();
          if (count > bank[active].match_quota[region][stype])
            count = bank[active].match_quota[region][stype];
          if (count > SeedsPerEngine) count = SeedsPerEngine;
          eligible.push_back(count);
          need.push_back((count + SeedsPerPass - 1) / SeedsPerPass);
          weight.push_back(bank[active].weight[stype]);
          granted.push_back(0);
        end
      end

      grant(need, weight, out.grants, out.grant_slots);
      foreach (out.grants[g]) begin
        int unsigned q;
        q = out.grants[g];
        out.type_grants[q%num_types]++;
        granted[q] += SeedsPerPass;
        if (granted[q] > eligible[q]) granted[q] = eligible[q];
      end

      for (int unsigned region = 0; region < NumRegions; region++) begin
        for (int unsigned stype = 0; stype < num_types; stype++) begin
          int unsigned q;
          q = region * num_types + stype;
          out.match_trunc[region][stype] = out.seeds[region][stype].size() - granted[q];
          for (int unsigned index = 0; index < granted[q]; index++) begin
            cand_t cand;
            seed_t seed;
            bit found;
            seed = out.seeds[region][stype][index];
            if (build == BUILD_DISPLACED) found = match_seed5(region, stype, index, seed, out, cand);
            else found = match_seed(region, stype, index, seed, out, cand);
            if (!found) continue;
            out.cands[region].push_back(cand);
          end
        end
      end
    endfunction

    // candidate admission

    function bit same_stubs(cand_t a, cand_t b);
      if (a.hit != b.hit) return 1'b0;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        if (a.hit[layer] && a.stub[layer].origin != b.stub[layer].origin) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit has_primary(cand_t cand);
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        if (cand.hit[layer] && cand.stub[layer].primary) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void admit(int unsigned region, slot_out out);
      int unsigned base[TypeSlots];
      int unsigned taken[TypeSlots];
      cand_t admitted[$];

      foreach (taken[stype]) taken[stype] = 0;
      base[0] = 0;
      for (int unsigned stype = 1; stype < TypeSlots; stype++) begin
        base[stype] = base[stype-1];
        if (stype - 1 < num_types) base[stype] += bank[active].fit_quota[region][stype-1];
      end

      foreach (out.cands[region][index]) begin
        cand_t cand;
        int unsigned stype;
        bit merged;

        cand  = out.cands[region][index];
        stype = cand.cid.stype;

        if (!has_primary(cand)) begin
          out.guests[region]++;
          continue;
        end

        merged = 1'b0;
        foreach (admitted[other]) if (same_stubs(admitted[other], cand)) merged = 1'b1;
        if (merged) begin
          out.merges[region]++;
          continue;
        end

        if (taken[stype] >= bank[active].fit_quota[region][stype]) begin
          out.fit_trunc[region][stype]++;
          continue;
        end
        out.lane[region][base[stype]+taken[stype]] = cand;
        taken[stype]++;
        admitted.push_back(cand);
      end
    endfunction

    // kalman fit

    function fit_state fit_start(int unsigned stype, helix_t par);
      fit_state state;
      state = new();
      state.x[0] = longint'($signed(par.rinv));
      state.x[1] = longint'($signed(par.phi0));
      state.x[2] = longint'($signed(par.tanl));
      state.x[3] = longint'($signed(par.z0));
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) state.p[i][j] = 0;
        state.p[i][i] = longint'(bank[active].cov_init[stype][i]);
        if (state.p[i][i] > CovMax) state.p[i][i] = CovMax;
      end
      return state;
    endfunction

    // one layer update, p is kept full and symmetric
    function void fit_update(fit_state state, int unsigned layer, stub_t h);
      longint r, m1, m2, p1, p2, e1, e2;
      longint c1[4], c2[4], k1[4], k2[4];
      longint s11, s12, s22, det, d, y0, t, u, y1, w1, w2;
      longint g[3];
      int f[3];
      int n;
      longint adj[3];

      r  = longint'(h.r);
      m1 = longint'($signed(h.phi)) <<< 2;
      m2 = longint'($signed(h.z)) <<< 3;

      fit_predict(state.x[0], state.x[1], state.x[2], state.x[3], r, p1, p2);
      e1 = sat(m1 - p1, ParW);
      e2 = sat(m2 - p2, ParW);

      for (int i = 0; i < 4; i++) begin
        c1[i] = sat(state.p[i][1] - ((state.p[i][0] * r) >>> 12), CovW);
        c2[i] = sat(state.p[i][3] + ((state.p[i][2] * r) >>> 9), CovW);
      end

      s11 = sat(c1[1] - ((c1[0] * r) >>> 12) + longint'(bank[active].var_phi[layer]), CovW);
      s12 = sat(c2[1] - ((c2[0] * r) >>> 12), CovW);
      s22 = sat(c2[3] + ((c2[2] * r) >>> 9) + longint'(bank[active].var_z[layer]), CovW);

      det = s11 * s22 - s12 * s12;
      if (det <= 0) begin
        state.chi2_layer[layer] = Chi2LayerMax;
        return;
      end

      n  = bitlen(det);
      d  = shl(det, 18 - n);
      y0 = longint'(bank[active].fit_recip[d[16:9]]);
      t  = (d * y0) >>> 17;
      u  = clamp((longint'(1) <<< 18) - t, 0, (longint'(1) <<< 18) - 1);
      y1 = (y0 * u + (longint'(1) <<< 16)) >>> 17;
      if (y1 > (longint'(1) <<< 18) - 1) y1 = (longint'(1) <<< 18) - 1;

      adj[Inv11] = s22;
      adj[Inv12] = -s12;
      adj[Inv22] = s11;
      for (int a = 0; a < 3; a++) begin
        if (adj[a] == 0) begin
          g[a] = 0;
          f[a] = 0;
        end else begin
          f[a] = bitlen(mag(adj[a])) - 17;
          g[a] = sat((shl(adj[a], -f[a]) * y1) >>> 17, ParW);
        end
      end

      for (int j = 0; j < 4; j++) begin
        k1[j] = comb(c1[j], c2[j], g, f, n, Inv11, Inv12, 14, 20, 18);
        k2[j] = comb(c1[j], c2[j], g, f, n, Inv12, Inv22, 14, 20, 18);
      end

      w1 = comb(e1, e2, g, f, n, Inv11, Inv12, 21, 26, 24);
      w2 = comb(e1, e2, g, f, n, Inv12, Inv22, 21, 26, 24);
      state.chi2_layer[layer] = int'(clamp((e1 * w1 + e2 * w2) >>> 14, 0, Chi2LayerMax));

      for (int j = 0; j < 4; j++) begin
        state.x[j] = sat(state.x[j] + ((k1[j] * e1 + k2[j] * e2 + (longint'(1) <<< 12)) >>> 13),
                         ParW);
      end

      for (int i = 0; i < 4; i++) begin
        for (int j = i; j < 4; j++) begin
          state.p[i][j] = sat(state.p[i][j] - ((c1[i] * k1[j] + c2[i] * k2[j]) >>> 13), CovW);
          state.p[j][i] = state.p[i][j];
        end
      end
    endfunction

    function longint comb(longint v1, longint v2, longint g[3], int f[3], int n, int a, int b,
                          int offset, int unsigned term_width, int unsigned width);
      longint first, second;
      first  = sat_shl(v1 * g[a], f[a] - n + offset, term_width);
      second = sat_shl(v2 * g[b], f[b] - n + offset, term_width);
      return sat(first + second, width);
    endfunction

    function fitted_t fit(cand_t cand);
      fitted_t track;
      fit_state state;
      int unsigned total;

      state = fit_start(cand.cid.stype, cand.par);
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        if (cand.hit[layer]) fit_update(state, layer, cand.stub[layer]);
      end

      track = '0;
      track.valid = cand.valid;
      track.cid = cand.cid;
      track.par.rinv = ParW'(state.x[0]);
      track.par.phi0 = ParW'(state.x[1]);
      track.par.tanl = ParW'(state.x[2]);
      track.par.z0 = ParW'(state.x[3]);
      track.hit = cand.hit;
      total = 0;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        track.chi2_layer[layer] = Chi2LayerW'(state.chi2_layer[layer]);
        total += state.chi2_layer[layer];
        if (cand.hit[layer]) track.origin[layer] = cand.stub[layer].origin;
      end
      track.chi2 = Chi2W'(sat_count(total, Chi2Max));
      return track;
    endfunction

    // duplicate removal over each region and its two neighbours

    function int unsigned shared_stubs(fitted_t a, fitted_t b);
      int unsigned count;
      count = 0;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        if (a.hit[layer] && b.hit[layer] && a.origin[layer] == b.origin[layer]) count++;
      end
      return count;
    endfunction

    function bit beats(fitted_t b, fitted_t a);
      if ($countones(b.hit) != $countones(a.hit)) return $countones(b.hit) > $countones(a.hit);
      if (b.chi2 != a.chi2) return b.chi2 < a.chi2;
      return b.cid < a.cid;
    endfunction

    function bit neighbours(int unsigned first, int unsigned second);
      return first == second || (first + 1) % NumRegions == second ||
          (second + 1) % NumRegions == first;
    endfunction

    function void remove_duplicates(slot_out out);
      for (int unsigned region = 0; region < NumRegions; region++) begin
        for (int unsigned slot = 0; slot < ThreadsPerLane; slot++) begin
          fitted_t a;
          a = out.fitted[region][slot];
          out.removed[region][slot] = 1'b0;
          if (!a.valid) continue;
          for (int unsigned other_region = 0; other_region < NumRegions; other_region++) begin
            if (!neighbours(region, other_region)) continue;
            for (int unsigned other = 0; other < ThreadsPerLane; other++) begin
              fitted_t b;
              b = out.fitted[other_region][other];
              if (!b.valid || (other_region == region && other == slot)) continue;
              if (shared_stubs(a, b) >= 2 && beats(b, a)) out.removed[region][slot] = 1'b1;
            end
          end
          if (out.removed[region][slot]) out.dup_removed[region]++;
        end
      end
    endfunction

    // ranking, caps and words

    function longint rank_key(fitted_t track);
      return (mag(longint'($signed(track.par.rinv))) <<< CidW) | longint'(track.cid);
    endfunction

    function bit [QualW-1:0] quality(fitted_t track);
      bit [QualW-1:0] bits;
      bits[2] = track.chi2 <= bank[active].q_chi2_tight;
      bits[1] = track.chi2 <= bank[active].q_chi2_loose;
      bits[0] = $countones(track.hit) >= bank[active].q_hits;
      return bits;
    endfunction

    function void rank(slot_out out);
      fitted_t survivors[$];
      longint keys[$];
      bit capped[$];
      fitted_t kept[$];
      longint kept_keys[$];

      for (int unsigned region = 0; region < NumRegions; region++) begin
        for (int unsigned slot = 0; slot < ThreadsPerLane; slot++) begin
          if (out.fitted[region][slot].valid && !out.removed[region][slot]) begin
            survivors.push_back(out.fitted[region][slot]);
            keys.push_back(rank_key(out.fitted[region][slot]));
          end
        end
      end

      foreach (survivors[index]) begin
        int unsigned region;
        int unsigned ahead;
        region = survivors[index].cid.region;
        ahead  = 0;
        foreach (survivors[other]) begin
          if (survivors[other].cid.region == region && keys[other] < keys[index]) ahead++;
        end
        capped.push_back(ahead >= bank[active].region_cap[region]);
        if (capped[index]) out.region_cap[region]++;
      end

      foreach (survivors[index]) begin
        int unsigned ahead;
        if (capped[index]) continue;
        ahead = 0;
        foreach (survivors[other]) if (!capped[other] && keys[other] < keys[index]) ahead++;
        if (ahead >= MaxTracks) begin
          out.overflow++;
        end else begin
          kept.push_back(survivors[index]);
          kept_keys.push_back(keys[index]);
        end
      end

      out.sent = {};
      for (int unsigned position = 0; position < kept.size(); position++) begin
        foreach (kept[index]) begin
          int unsigned ahead;
          ahead = 0;
          foreach (kept_keys[other]) if (kept_keys[other] < kept_keys[index]) ahead++;
          if (ahead == position) out.sent.push_back(kept[index]);
        end
      end
      out.tracks = out.sent.size();
    endfunction

    function bit [TrackW-1:0] track_word(fitted_t track, longint d0 = 0);
      track_word_t word;
      word = '0;
      word.rinv = track.par.rinv;
      word.phi0 = track.par.phi0;
      word.tanl = track.par.tanl;
      word.z0 = track.par.z0;
      word.chi2 = track.chi2;
      word.hit = track.hit;
      word.quality = quality(track);
      word.cid = track.cid;
      word.d0 = D0W'(d0);
      return word;
    endfunction

    function bit [TrackW-1:0] header_word(slot_out out);
      header_word_t word;
      word = '0;
      word.tag = out.tag;
      word.number = out.number;
      word.count = 7'(out.tracks);
      word.link_err = out.link_err;
      word.flags = out.flags;
      return word;
    endfunction

    function void summarize(slot_out out);
      int unsigned port, budget, pair, sbuf, match_total, guest, merge, fit_total;
      int unsigned dup, cap;
      readout_head_t   head;
      readout_counts_t counts;

      port = 0;
      budget = 0;
      pair = 0;
      sbuf = 0;
      match_total = 0;
      guest = 0;
      merge = 0;
      fit_total = 0;
      dup = 0;
      cap = 0;
      for (int unsigned m = 0; m < NumMems; m++) begin
        port += out.port_trunc[m];
        budget += out.budget_trunc[m];
      end
      for (int unsigned region = 0; region < NumRegions; region++) begin
        for (int unsigned stype = 0; stype < TypeSlots; stype++) begin
          pair += out.pair_trunc[region][stype];
          sbuf += out.sbuf_trunc[region][stype];
          match_total += out.match_trunc[region][stype];
          fit_total += out.fit_trunc[region][stype];
        end
        guest += out.guests[region];
        merge += out.merges[region];
        dup += out.dup_removed[region];
        cap += out.region_cap[region];
      end

      out.flags.router_port = port > 0;
      out.flags.router_budget = budget > 0;
      out.flags.seeding = pair + sbuf > 0;
      out.flags.match = match_total > 0;
      out.flags.fit = fit_total > 0;
      out.flags.output_cap = cap + out.overflow > 0;

      head = '0;
      head.kind = ReadoutKindEvent;
      head.tag = out.tag;
      head.number = out.number;
      head.link_err = out.link_err;
      head.count = 8'(out.tracks);
      head.flags = out.flags;

      counts.router_port = CntW'(sat_count(port, CntMax));
      counts.router_budget = CntW'(sat_count(budget, CntMax));
      counts.pair = CntW'(sat_count(pair, CntMax));
      counts.seed_buffer = CntW'(sat_count(sbuf, CntMax));
      counts.match = CntW'(sat_count(match_total, CntMax));
      counts.guest = CntW'(sat_count(guest, CntMax));
      counts.merge = CntW'(sat_count(merge, CntMax));
      counts.fit = CntW'(sat_count(fit_total, CntMax));
      counts.dup_removed = CntW'(sat_count(dup, CntMax));
      counts.region_cap = CntW'(sat_count(cap, CntMax));
      counts.overflow = CntW'(sat_count(out.overflow, CntMax));
      counts.unrouted = (CntW - 1)'(sat_count(out.unrouted, UnroutedMax));
      counts.page_drop = 1'b0;

      out.record[0] = head;
      out.record[1] = counts[3*ReadoutW-1-:ReadoutW];
      out.record[2] = counts[2*ReadoutW-1-:ReadoutW];
      out.record[3] = counts[ReadoutW-1:0];

      out.words = {};
      out.words.push_back(header_word(out));
      foreach (out.sent[index]) begin
        cid_t cid;
        cid = out.sent[index].cid;
        out.words.push_back(track_word(out.sent[index],
                                       out.track_d0[cid.region][cid.stype][cid.index]));
      end
    endfunction

    // one slot

    function slot_out run_slot(slot_in in);
      slot_out out;
      bit [TagW-1:0] tag;
      stub_word_t words[$];
      origin_t origins[$];

      out = new();
      out.number = next_number;
      out.bank = active;
      next_number++;

      if (!vote(in, tag)) begin
        empty_run++;
        if (empty_run >= loss) align_lost = 1'b1;
        return out;
      end
      empty_run = 0;
      out.valid = 1'b1;
      out.tag   = tag;

      for (int unsigned link = 0; link < NumLinks; link++) begin
        bit [NumCauses-1:0] fail;
        if (!in.enable[link]) continue;
        check_link(in, link, tag, fail);
        for (int unsigned cause = 0; cause < NumCauses; cause++) begin
          out.link_fail[link][cause] = fail[cause];
        end
        out.link_err[link] = |fail;
      end

      for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
        for (int unsigned link = 0; link < NumLinks; link++) begin
          origin_t origin;
          if (!in.enable[link] || out.link_err[link] || !in.stub_valid[link][cycle]) continue;
          origin.link  = LinkW'(link);
          origin.cycle = CycleW'(cycle);
          words.push_back(in.stub[link][cycle]);
          origins.push_back(origin);
        end
      end

      route(words, origins, out);

      for (int unsigned region = 0; region < NumRegions; region++) begin
        for (int unsigned stype = 0; stype < num_types; stype++) begin
          if (SeedLayers[stype].triplet) triplet_engine(region, stype, out);
          else seed_engine(region, stype, out);
        end
      end

      match(out);
      add_grants(out);

      for (int unsigned region = 0; region < NumRegions; region++) begin
        admit(region, out);
        for (int unsigned slot = 0; slot < ThreadsPerLane; slot++) begin
          if (!out.lane[region][slot].valid) continue;
          if (build == BUILD_DISPLACED) out.fitted[region][slot] = fit_displaced(out, region, slot);
          else out.fitted[region][slot] = fit(out.lane[region][slot]);
        end
      end

      remove_duplicates(out);
      rank(out);
      summarize(out);
      return out;
    endfunction

    // displaced build

    function void set_disp(bit b, disp_bank_t value);
      disp[b] = value;
    endfunction

    function bit triplet_cut(int unsigned stype, helix5_t par);
      helix_t four;
      four = '{rinv: par.rinv, phi0: par.phi0, tanl: par.tanl, z0: par.z0};
      return seed_cut(stype, four) &&
          mag(longint'($signed(par.d0))) <= longint'(disp[active].d0_max[stype]);
    endfunction

    // address of the confirming stub among the third copies of the given classes, -1 when the
    // window holds none of them
    function int triplet_window(int unsigned stype, helix_t pair, stub_t third[$],
                                bit [NumClasses-1:0] classes);
      longint radius, phi_w, z_w, best_dphi;
      int best;

      radius = longint'(bank[active].radius[SeedLayers[stype].third]);
      phi_w = sat(longint'($signed(pair.phi0)) - ((longint'($signed(pair.rinv)) * radius) >>> 12),
                  ParW);
      z_w = sat(longint'($signed(pair.z0)) + ((longint'($signed(pair.tanl)) * radius) >>> 9), ParW);

      best = -1;
      best_dphi = 0;
      foreach (third[address]) begin
        longint dphi, dz;
        if (!classes[copy_class(third[address])]) continue;
        dphi = mag((longint'($signed(third[address].phi)) <<< 2) - phi_w);
        dz   = mag((longint'($signed(third[address].z)) <<< 3) - z_w);
        if (dphi > longint'(disp[active].trip_dphi[stype])) continue;
        if (dz > longint'(disp[active].trip_dz[stype])) continue;
        if (best < 0 || dphi < best_dphi) begin
          best = address;
          best_dphi = dphi;
        end
      end
      return best;
    endfunction

    // a pair of two primary copies takes an upper-band third copy only when its window holds no
    // primary one, and its triplet is then late
    function int triplet_confirm(int unsigned stype, helix_t pair, stub_t third[$],
                                 bit primary_pair, output bit late);
      bit [NumClasses-1:0] primary, upper;
      int best;

      primary = '0;
      primary[COPY_PRIMARY] = 1'b1;
      upper = '0;
      upper[COPY_UPPER] = 1'b1;
      late = 1'b0;
      if (!primary_pair) return triplet_window(stype, pair, third, primary | upper);
      best = triplet_window(stype, pair, third, primary);
      if (best >= 0) return best;
      best = triplet_window(stype, pair, third, upper);
      late = best >= 0;
      return best;
    endfunction

    function helix5_t triplet_helix(int unsigned stype, helix_t pair, stub_t c);
      helix5_t par;
      longint rinv_p, phi0_p, e3, d0, rinv, phi0;

      rinv_p = longint'($signed(pair.rinv));
      phi0_p = longint'($signed(pair.phi0));
      e3 = sat((longint'($signed(c.phi)) <<< 2) - sat(phi0_p - ((rinv_p * longint'(c.r)) >>> 12),
                                                     ParW), ParW);
      d0 = sat((-(e3 * longint'(disp[active].d0_gain[stype]))) >>> 10, D0W);
      rinv = sat(rinv_p + ((d0 * longint'(disp[active].rinv_corr[stype])) >>> 12), ParW);
      phi0 = sat(phi0_p + ((d0 * longint'(disp[active].phi0_corr[stype])) >>> 12), ParW);

      par.rinv = ParW'(rinv);
      par.phi0 = ParW'(phi0);
      par.tanl = pair.tanl;
      par.z0 = pair.z0;
      par.d0 = D0W'(d0);
      return par;
    endfunction

    function void store_triplet(int unsigned region, int unsigned stype, seed3_t seed,
                                slot_out out);
      seed_t four;
      if (out.seeds[region][stype].size() >= SeedsPerEngine) begin
        out.sbuf_trunc[region][stype]++;
        return;
      end
      four.par = '{rinv: seed.par.rinv, phi0: seed.par.phi0, tanl: seed.par.tanl,
                   z0: seed.par.z0};
      four.inner_addr = seed.inner_addr;
      four.outer_addr = seed.outer_addr;
      out.seeds[region][stype].push_back(four);
      out.seeds3[region][stype].push_back(seed);
    endfunction

    function void triplet_engine(int unsigned region, int unsigned stype, slot_out out);
      stub_t inner[$];
      stub_t outer[$];
      stub_t third[$];
      int unsigned visits[$];
      int unsigned inner_addr[$];
      int unsigned outer_addr[$];
      int unsigned issue;
      seed3_t late_seeds[$];
      int unsigned late_count;

      inner = out.mem[seed_mem(region, stype, 1'b0)];
      outer = out.mem[seed_mem(region, stype, 1'b1)];
      third = out.mem[region * MemsPerRegion + mem_of_layer(SeedLayers[stype].third, 1'b0)];
      pair_order(stype, inner, outer, visits, inner_addr, outer_addr);
      issue = 0;
      late_count = 0;

      foreach (visits[k]) begin
        stub_t a, b;
        helix_t pair;
        seed3_t seed;
        bit late;
        int c;
        issue = issue_cycle(k, visits[k], issue);
        if (issue > PairLastIssue) begin
          out.pair_trunc[region][stype]++;
          continue;
        end

        a = inner[inner_addr[k]];
        b = outer[outer_addr[k]];
        pair = tracklet(stype, a, b);
        c = triplet_confirm(stype, pair, third, a.primary && b.primary, late);
        if (c < 0) continue;

        seed.par = triplet_helix(stype, pair, third[c]);
        seed.inner_addr = AddrW'(inner_addr[k]);
        seed.outer_addr = AddrW'(outer_addr[k]);
        seed.third_addr = AddrW'(c);
        if (!triplet_cut(stype, seed.par)) continue;
        if (!late) begin
          store_triplet(region, stype, seed, out);
        end else begin
          if (late_count < LateLimit) late_seeds.push_back(seed);
          else out.sbuf_trunc[region][stype]++;
          late_count++;
        end
      end

      // late triplets after every other triplet of the event
      foreach (late_seeds[index]) store_triplet(region, stype, late_seeds[index], out);
    endfunction

    // d0 of the seed of a candidate, 0 for a pair type
    function longint seed_d0(slot_out out, cid_t cid);
      if (!SeedLayers[cid.stype].triplet) return 0;
      return longint'($signed(out.seeds3[cid.region][cid.stype][cid.index].par.d0));
    endfunction

    function void project5(helix_t par, longint d0, int unsigned layer, output longint phi_p,
                           output longint z_p);
      longint radius;
      radius = longint'(bank[active].radius[layer]);
      phi_p = sat(longint'($signed(par.phi0)) - ((longint'($signed(par.rinv)) * radius) >>> 12)
                  - ((d0 * longint'(disp[active].d0_proj[layer])) >>> 16), ParW);
      z_p = sat(longint'($signed(par.z0)) + ((longint'($signed(par.tanl)) * radius) >>> 9), ParW);
    endfunction

    function bit match_seed5(int unsigned region, int unsigned stype, int unsigned index,
                             seed_t seed, slot_out out, output cand_t cand);
      seed_layers_t layers;
      int unsigned matched;
      longint d0;

      layers = SeedLayers[stype];
      cand = '0;
      cand.cid.region = RegionW'(region);
      cand.cid.stype = TypeW'(stype);
      cand.cid.index = SeedIdxW'(index);
      cand.par = seed.par;
      cand.hit[layers.inner] = 1'b1;
      cand.stub[layers.inner] = out.mem[seed_mem(region, stype, 1'b0)][seed.inner_addr];
      cand.hit[layers.outer] = 1'b1;
      cand.stub[layers.outer] = out.mem[seed_mem(region, stype, 1'b1)][seed.outer_addr];
      d0 = seed_d0(out, cand.cid);
      if (layers.triplet) begin
        cand.hit[layers.third] = 1'b1;
        cand.stub[layers.third] =
            out.mem[region * MemsPerRegion + mem_of_layer(layers.third, 1'b0)]
                   [out.seeds3[region][stype][index].third_addr];
      end

      matched = 0;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        longint phi_p, z_p;
        int unsigned m;
        int best;
        if (!layers.proj[layer]) continue;
        project5(seed.par, d0, layer, phi_p, z_p);
        m = region * MemsPerRegion + mem_of_layer(LayerW'(layer), z_p >= 0);
        best = best_stub(stype, layer, phi_p, z_p, out.mem[m]);
        if (best < 0) continue;
        cand.hit[layer]  = 1'b1;
        cand.stub[layer] = out.mem[m][best];
        matched++;
      end

      cand.valid = matched >= bank[active].min_layers;
      return cand.valid;
    endfunction

    // five-parameter fit of the candidate in one thread slot
    function fitted_t fit_displaced(slot_out out, int unsigned region, int unsigned slot);
      cand_t cand;
      helix5_t seed;
      fit5_state state;
      fitted_t track;

      cand = out.lane[region][slot];
      seed.rinv = cand.par.rinv;
      seed.phi0 = cand.par.phi0;
      seed.tanl = cand.par.tanl;
      seed.z0 = cand.par.z0;
      seed.d0 = D0W'(seed_d0(out, cand.cid));
      state = fit5(bank[active], disp[active], cand.cid.stype, seed, cand.hit, cand.stub);
      out.fits5[region][slot] = state;
      out.track_d0[cand.cid.region][cand.cid.stype][cand.cid.index] = state.x[4];

      track = '0;
      track.valid = cand.valid;
      track.cid = cand.cid;
      track.par.rinv = ParW'(state.x[0]);
      track.par.phi0 = ParW'(state.x[1]);
      track.par.tanl = ParW'(state.x[2]);
      track.par.z0 = ParW'(state.x[3]);
      track.hit = cand.hit;
      track.chi2 = Chi2W'(state.chi2);
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        track.chi2_layer[layer] = Chi2LayerW'(state.chi2_layer[layer]);
        if (cand.hit[layer]) track.origin[layer] = cand.stub[layer].origin;
      end
      return track;
    endfunction

  endclass

endpackage
