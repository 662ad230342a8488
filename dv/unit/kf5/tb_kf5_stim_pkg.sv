package tb_kf5_stim_pkg;

  import gct_pkg::*;
  import gct_const_pkg::*;
  import tb_kf_stim_pkg::*;

  typedef enum int {
    STIM5_PROMPT,
    STIM5_DISPLACED,
    STIM5_TRIPLET,
    STIM5_R_ZERO,
    STIM5_SAT,
    STIM5_EDGE,
    STIM5_RAND,
    STIM5_MISS
  } stim5_e;

  typedef logic [NumSeedTypesMax-1:0][CovW-1:0] cov_d0_t;

  // start variances of d0, one set a bank
  function automatic cov_d0_t make_cov_d0(int kind);
    cov_d0_t v;
    v = gct_kf_pkg::DefaultCovInitD0;
    if (kind == 1) begin
      v[0] = '1;
      v[1] = CovW'(8388607);
      v[2] = '0;
      v[3] = CovW'(1);
      v[4] = CovW'(8388608);
      v[5] = CovW'(4000000);
      v[6] = CovW'(300);
      v[7] = CovW'($urandom_range(0, 1 << 20));
    end
    return v;
  endfunction

  function automatic cand5_t widen(cand_t c, int signed d0);
    cand5_t w;
    w.valid = c.valid;
    w.cid = c.cid;
    w.par.rinv = c.par.rinv;
    w.par.phi0 = c.par.phi0;
    w.par.tanl = c.par.tanl;
    w.par.z0 = c.par.z0;
    w.par.d0 = D0W'(d0);
    w.hit = c.hit;
    w.stub = c.stub;
    return w;
  endfunction

  // azimuth of the d0 term at r (half mm), in stored phi units: d0 / r in radians
  function automatic int signed d0_turn(longint d0, longint r);
    real mm, rad;
    if (r == 0) return 0;
    mm  = real'(d0) / 128.0;
    rad = mm / (real'(r) / 2.0);
    return int'(rad * 131072.0 / (2.0 * $acos(-1.0)));
  endfunction

  // a track with impact parameter d0 and stubs along it, seeded with a slightly wrong d0
  function automatic cand5_t make_track(cand_t base, const_bank_t c, int signed d0,
                                        int signed seed_d0);
    cand5_t w;
    w = widen(base, seed_d0);
    for (int l = 0; l < NumLayers; l++) begin
      if (w.hit[l]) begin
        w.stub[l].phi = PhiStoredW'(clip(longint'($signed(w.stub[l].phi)) -
                                         d0_turn(d0, longint'(w.stub[l].r)), PhiStoredW));
      end
    end
    return w;
  endfunction

  function automatic int signed pick_d0();
    case ($urandom_range(
        0, 5
    ))
      0: return 0;
      1: return (1 << 17) - 1;
      2: return -(1 << 17);
      3: return urange(-2560, 2560);
      4: return urange(-40000, 40000);
      default: return int'($urandom);
    endcase
  endfunction

  function automatic cand5_t make_cand5(stim5_e kind, const_bank_t c, int region, int slot);
    cand_t base;
    cand5_t w;
    int signed d0;
    case (kind)
      // d0 = 0 on the prompt helix
      STIM5_PROMPT: begin
        base = make_cand(STIM_REAL, c, region, slot);
        w = widen(base, 0);
      end
      // displaced tracks up to and beyond the configured range
      STIM5_DISPLACED: begin
        base = make_cand(STIM_REAL, c, region, slot);
        d0 = (slot < 4) ? urange(-2560, 2560) : (slot < 8) ? urange(-20000, 20000) :
            pick4((1 << 17) - 1, -(1 << 17), 2560, -2560);
        w = make_track(base, c, d0, d0 + urange(-200, 200));
      end
      // outer-layer seed of a triplet type, fitted from L1 with a broad prior
      STIM5_TRIPLET: begin
        base = make_cand(STIM_REAL, c, region, slot);
        base.cid.stype = TypeW'(FirstTripletType + (slot % NumTripletTypes));
        base.hit = (slot % 3 == 0) ? '1 : NumLayers'(6'b111100 | NumLayers'($urandom_range(0, 3)));
        d0 = urange(-2560, 2560);
        w = make_track(base, c, d0, d0 + urange(-300, 300));
      end
      // stubs at r = 0 take the branch of 1b without a reciprocal
      STIM5_R_ZERO: begin
        base = make_cand(STIM_REAL, c, region, slot);
        w = widen(base, pick_d0());
        for (int l = 0; l < NumLayers; l++) begin
          if (w.hit[l] && (l % 2 == slot % 2 || slot >= 8)) w.stub[l].r = '0;
        end
      end
      STIM5_SAT: begin
        base = make_cand(STIM_SAT, c, region, slot);
        w = widen(base, pick_d0());
      end
      STIM5_EDGE: begin
        base = make_cand(STIM_EDGE, c, region, slot);
        w = widen(base, pick4(0, 1, -1, urange(-100, 100)));
      end
      STIM5_MISS: begin
        base = make_cand(STIM_MISS, c, region, slot);
        w = widen(base, urange(-2560, 2560));
      end
      default: begin
        base = make_cand(STIM_RAND, c, region, slot);
        w = widen(base, pick_d0());
      end
    endcase
    if (!w.valid) w = '0;
    return w;
  endfunction

endpackage
