package tb_kf5_model_pkg;

  import gct_pkg::*;

  typedef logic signed [127:0] num_t;

  typedef struct {
    num_t x[5];
    num_t p[5][5];
    num_t chi2_layer[6];
  } fit5_state_t;

  // a thread after every pass, and its fitted track
  typedef struct {
    fit5_state_t after[6];
    fitted5_t    track;
  } fit5_trace_t;

  // how often each clamp and corner case was reached
  typedef enum int {
    SEEN_UPDATE,
    SEEN_R_ZERO,
    SEEN_SLOPE_MAX,
    SEEN_SLOPE_UR,
    SEEN_A0_SAT,
    SEEN_A1_SAT,
    SEEN_ARG_SAT,
    SEEN_P1_SAT,
    SEEN_P2_SAT,
    SEEN_E1_SAT,
    SEEN_E2_SAT,
    SEEN_C1_SAT,
    SEEN_C2_SAT,
    SEEN_S_SAT,
    SEEN_DET_ZERO,
    SEEN_DET_NEGATIVE,
    SEEN_RECIP_U,
    SEEN_RECIP_MAX,
    SEEN_NORM_SAT,
    SEEN_TERM_SAT,
    SEEN_GAIN_SAT,
    SEEN_WVEC_SAT,
    SEEN_CHI2_LOW,
    SEEN_CHI2_HIGH,
    SEEN_PAR_SAT,
    SEEN_COV_SAT,
    SEEN_D0_LARGE,
    NUM_SEEN
  } seen_e;

  int unsigned seen[NUM_SEEN];

  function automatic void note(seen_e what, bit cond);
    if (cond) seen[what]++;
  endfunction

  function automatic num_t pow2(int k);
    return num_t'(1) <<< k;
  endfunction

  function automatic num_t sat(num_t v, int w);
    num_t hi;
    num_t lo;
    hi = pow2(w - 1) - 1;
    lo = -pow2(w - 1);
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  function automatic num_t clamp(num_t v, num_t lo, num_t hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  function automatic num_t min2(num_t a, num_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic int bitlen(num_t v);
    int len;
    len = 0;
    while (v > 0) begin
      v = v >>> 1;
      len++;
    end
    return len;
  endfunction

  function automatic num_t shl(num_t v, int k);
    if (k >= 0) return v <<< k;
    return v >>> (-k);
  endfunction

  function automatic num_t entry(fit5_state_t st, int i, int j);
    return (i <= j) ? st.p[i][j] : st.p[j][i];
  endfunction

  // table seed and one newton step, for 1/r and for 1/det
  function automatic void reciprocal(input num_t v, input const_bank_t c, output int n,
                                     output num_t y1, output bit u_clamped, output bit y1_max);
    num_t d, y0, t, u, y;
    n = bitlen(v);
    d = shl(v, 18 - n);
    y0 = num_t'(c.fit_recip[int'((d>>>9)&255)]);
    t = (d * y0) >>> 17;
    u = clamp(pow2(18) - t, 0, pow2(18) - 1);
    u_clamped = (u != pow2(18) - t);
    y = (y0 * u + pow2(16)) >>> 17;
    y1 = min2(y, pow2(18) - 1);
    y1_max = (y1 != y);
  endfunction

  // w = asin(x) / x - 1 in units of 2^-18
  function automatic num_t series(num_t x);
    num_t q, h2, h1;
    q  = (x * x + pow2(17)) >>> 18;
    h2 = (num_t'(175797) * q + pow2(15)) >>> 16;
    h1 = ((num_t'(119696) + h2) * q + pow2(15)) >>> 16;
    return ((num_t'(107802) + h1) * q + pow2(15)) >>> 16;
  endfunction

  // step 1b
  function automatic num_t slope(num_t r, const_bank_t c);
    int nr;
    num_t y1r, g;
    bit u_clamped, y1_max;
    if (r == 0) begin
      seen[SEEN_R_ZERO]++;
      return 0;
    end
    reciprocal(r, c, nr, y1r, u_clamped, y1_max);
    note(SEEN_SLOPE_UR, u_clamped || y1_max);
    g = (y1r * num_t'(83443) + pow2(nr + 5)) >>> (nr + 6);
    note(SEEN_SLOPE_MAX, g > pow2(18) - 1);
    return min2(g, pow2(18) - 1);
  endfunction

  // step 2 with the lines of step 2b
  function automatic void residual(input fit5_state_t st, input num_t r, input num_t g,
                                   input num_t m1, input num_t m2, output num_t e1,
                                   output num_t e2);
    num_t a, b, w, af, dl, v, ep, ep2, a0, a1, arg, wa, lam, bl, p1, p2, raw;
    a   = (st.x[0] * r + pow2(11)) >>> 12;
    b   = (st.x[2] * r + pow2(8)) >>> 9;
    w   = series(a);
    af  = (st.x[0] * r + pow2(7)) >>> 8;
    dl  = (st.x[4] * g + pow2(11)) >>> 12;
    v   = (dl * dl * num_t'(20213) + pow2(36)) >>> 37;
    ep  = (af * dl * num_t'(20213) + pow2(35)) >>> 36;
    ep2 = (ep * ep + pow2(17)) >>> 18;
    raw = af + dl + ((af * v + pow2(17)) >>> 18);
    a0  = sat(raw, 22);
    note(SEEN_A0_SAT, a0 != raw);
    raw = a0 - ((a0 * ep + pow2(17)) >>> 18) + ((a0 * ep2 + pow2(17)) >>> 18);
    a1  = sat(raw, 22);
    note(SEEN_A1_SAT, a1 != raw);
    raw = (a1 + pow2(3)) >>> 4;
    arg = sat(raw, 18);
    note(SEEN_ARG_SAT, arg != raw);
    wa  = series(arg);
    lam = pow2(18) - ((v + ep + 1) >>> 1);
    bl  = (b * lam + pow2(17)) >>> 18;
    raw = st.x[1] - ((a1 + ((a1 * wa + pow2(17)) >>> 18) + pow2(3)) >>> 4);
    p1  = sat(raw, 18);
    note(SEEN_P1_SAT, p1 != raw);
    raw = st.x[3] + bl + ((bl * w + pow2(17)) >>> 18);
    p2  = sat(raw, 18);
    note(SEEN_P2_SAT, p2 != raw);
    e1 = sat(m1 - p1, 18);
    e2 = sat(m2 - p2, 18);
    note(SEEN_E1_SAT, e1 != m1 - p1);
    note(SEEN_E2_SAT, e2 != m2 - p2);
  endfunction

  // step 7
  function automatic void normalize(input num_t a, input num_t y1, output num_t g, output int f);
    num_t mag, raw;
    if (a == 0) begin
      g = 0;
      f = 0;
      return;
    end
    mag = (a < 0) ? -a : a;
    f   = bitlen(mag) - 17;
    raw = (shl(a, -f) * y1) >>> 17;
    g   = sat(raw, 18);
    note(SEEN_NORM_SAT, g != raw);
  endfunction

  // step 8
  function automatic num_t comb(num_t v1, num_t v2, num_t ga, int fa, num_t gb, int fb, int n,
                                int o, int tw, int w);
    num_t t1, t2, sum;
    t1 = sat(shl(v1 * ga, fa - n + o), tw);
    t2 = sat(shl(v2 * gb, fb - n + o), tw);
    note(SEEN_TERM_SAT, t1 != shl(v1 * ga, fa - n + o) || t2 != shl(v2 * gb, fb - n + o));
    sum = sat(t1 + t2, w);
    if (sum != t1 + t2) begin
      if (w == 23) seen[SEEN_GAIN_SAT]++;
      else seen[SEEN_WVEC_SAT]++;
    end
    return sum;
  endfunction

  // one layer with a hit, returns the chi-square of the layer
  function automatic num_t update(inout fit5_state_t st, input stub_t h, input const_bank_t c,
                                  input int layer);
    num_t r, m1, m2, g, e1, e2, raw;
    num_t c1[5];
    num_t c2[5];
    num_t s11, s12, s22, det, y1;
    num_t g11, g12, g22;
    int f11, f12, f22, n;
    num_t k1[5];
    num_t k2[5];
    num_t w1, w2, q, next;
    bit u_clamped, y1_max;
    fit5_state_t old;

    seen[SEEN_UPDATE]++;
    r  = num_t'(h.r);
    m1 = num_t'(h.phi) <<< 2;
    m2 = num_t'(h.z) <<< 3;
    g  = slope(r, c);
    residual(st, r, g, m1, m2, e1, e2);

    for (int i = 0; i < 5; i++) begin
      raw   = entry(st, i, 1) - ((entry(st, i, 0) * r) >>> 12) - ((entry(st, i, 4) * g) >>> 16);
      c1[i] = sat(raw, 24);
      note(SEEN_C1_SAT, c1[i] != raw);
      raw   = entry(st, i, 3) + ((entry(st, i, 2) * r) >>> 9);
      c2[i] = sat(raw, 24);
      note(SEEN_C2_SAT, c2[i] != raw);
    end
    raw = c1[1] - ((c1[0] * r) >>> 12) - ((c1[4] * g) >>> 16) + num_t'(c.var_phi[layer]);
    s11 = sat(raw, 24);
    note(SEEN_S_SAT, s11 != raw);
    raw = c2[1] - ((c2[0] * r) >>> 12) - ((c2[4] * g) >>> 16);
    s12 = sat(raw, 24);
    note(SEEN_S_SAT, s12 != raw);
    raw = c2[3] + ((c2[2] * r) >>> 9) + num_t'(c.var_z[layer]);
    s22 = sat(raw, 24);
    note(SEEN_S_SAT, s22 != raw);

    det = s11 * s22 - s12 * s12;
    if (det <= 0) begin
      if (det == 0) seen[SEEN_DET_ZERO]++;
      else seen[SEEN_DET_NEGATIVE]++;
      return 4095;
    end

    reciprocal(det, c, n, y1, u_clamped, y1_max);
    note(SEEN_RECIP_U, u_clamped);
    note(SEEN_RECIP_MAX, y1_max);
    normalize(s22, y1, g11, f11);
    normalize(-s12, y1, g12, f12);
    normalize(s11, y1, g22, f22);

    for (int j = 0; j < 5; j++) begin
      k1[j] = comb(c1[j], c2[j], g11, f11, g12, f12, n, 18, 25, 23);
      k2[j] = comb(c1[j], c2[j], g12, f12, g22, f22, n, 18, 25, 23);
    end
    w1 = comb(e1, e2, g11, f11, g12, f12, n, 21, 26, 24);
    w2 = comb(e1, e2, g12, f12, g22, f22, n, 21, 26, 24);
    q  = (e1 * w1 + e2 * w2) >>> 14;
    note(SEEN_CHI2_LOW, q < 0);
    note(SEEN_CHI2_HIGH, q > 4095);

    old = st;
    for (int j = 0; j < 5; j++) begin
      next = old.x[j] + ((k1[j] * e1 + k2[j] * e2 + pow2(16)) >>> 17);
      st.x[j] = sat(next, 18);
      note(SEEN_PAR_SAT, st.x[j] != next);
    end
    for (int i = 0; i < 5; i++) begin
      for (int j = i; j < 5; j++) begin
        next = old.p[i][j] - ((c1[i] * k1[j] + c2[i] * k2[j]) >>> 17);
        st.p[i][j] = sat(next, 24);
        note(SEEN_COV_SAT, st.p[i][j] != next);
      end
    end
    return clamp(q, 0, 4095);
  endfunction

  // a whole thread, from the candidate to the fitted track
  function automatic fit5_trace_t fit(cand5_t cand, const_bank_t c,
                                      logic [NumSeedTypesMax-1:0][CovW-1:0] cov_d0);
    fit5_trace_t tr;
    fit5_state_t st;
    num_t init, total;

    tr.track = '0;
    for (int i = 0; i < 5; i++) begin
      st.x[i] = 0;
      for (int j = 0; j < 5; j++) st.p[i][j] = 0;
    end
    for (int l = 0; l < 6; l++) st.chi2_layer[l] = 0;

    st.x[0] = num_t'(cand.par.rinv);
    st.x[1] = num_t'(cand.par.phi0);
    st.x[2] = num_t'(cand.par.tanl);
    st.x[3] = num_t'(cand.par.z0);
    st.x[4] = num_t'(cand.par.d0);
    note(SEEN_D0_LARGE, cand.valid && (st.x[4] > 2560 || st.x[4] < -2560));
    for (int k = 0; k < 5; k++) begin
      init = (k < 4) ? num_t'({1'b0, c.cov_init[cand.cid.stype][k]}) :
          num_t'({1'b0, cov_d0[cand.cid.stype]});
      st.p[k][k] = min2(init, pow2(23) - 1);
    end

    total = 0;
    for (int l = 0; l < 6; l++) begin
      if (cand.valid && cand.hit[l]) st.chi2_layer[l] = update(st, cand.stub[l], c, l);
      total += st.chi2_layer[l];
      tr.after[l] = st;
    end

    if (!cand.valid) return tr;
    tr.track.valid = 1'b1;
    tr.track.cid = cand.cid;
    tr.track.par.rinv = ParW'(st.x[0]);
    tr.track.par.phi0 = ParW'(st.x[1]);
    tr.track.par.tanl = ParW'(st.x[2]);
    tr.track.par.z0 = ParW'(st.x[3]);
    tr.track.par.d0 = D0W'(st.x[4]);
    tr.track.chi2 = Chi2W'(min2(total, 65535));
    for (int l = 0; l < 6; l++) begin
      tr.track.chi2_layer[l] = Chi2LayerW'(st.chi2_layer[l]);
      tr.track.origin[l] = cand.stub[l].origin;
    end
    tr.track.hit = cand.hit;
    return tr;
  endfunction

endpackage
